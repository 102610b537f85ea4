#include <string.h>

#include "apz_model_internal.h"

#define UNWRITTEN (-128)

void apz_fixed_init(struct apz_context *c) {
  int k;
  int n;
  int j;
  int a;

  for (k = 0; k < c->symbols; k++) {
    const struct apz_symbol_stats *stats = &c->stats[k];
    uint16_t *metric = &c->metric[k * c->slots];
    int sum[APZ_MAX_SLOTS] = {0};

    for (n = 0; n < c->nz_max; n++) {
      if (stats->pair_metric[n] > 0) {
        sum[stats->pair_slot[n]] = stats->pair_metric[n];
      }
    }
    for (a = 0; a < APZ_APERTURES; a++) {
      if (stats->span_valid[a]) {
        for (j = stats->span_first[a]; j <= stats->span_last[a]; j++) {
          sum[j] += c->erase[a];
        }
      }
    }
    for (j = 0; j < c->slots; j++) {
      metric[j] = (uint16_t)(sum[j] > APZ_METRIC_MAX ? APZ_METRIC_MAX : sum[j]);
    }
  }

  memset(c->ext, 0, APZ_CODED_BITS);
  c->passes = 0;
  c->initialized = 1;
}

/* inner SISO */

struct inner_symbol {
  int prior[APZ_MAX_M_LOG2];
  int gamma[2][APZ_MAX_SLOTS];
  int super_gamma[2][2];
};

static void inner_symbol_load(const struct apz_context *c, int k, const int8_t *memory,
                              struct inner_symbol *symbol) {
  const uint16_t *metric = &c->metric[k * c->slots];
  int m = c->m_log2;
  int leaves[APZ_MAX_SLOTS];
  int prior_sum[APZ_MAX_SLOTS];
  int word;
  int i;
  int s;
  int next;

  for (i = 0; i < m; i++) {
    symbol->prior[i] = memory ? memory[m * k + i] : 0;
  }

  /* edge gammas, each prior sum extends the one without the lowest set bit */
  prior_sum[0] = 0;
  for (word = 1; word < c->slots; word++) {
    int low = word & -word;
    int bit = 0;
    while ((low >> bit) > 1) {
      bit++;
    }
    prior_sum[word] = prior_sum[word ^ low] + symbol->prior[m - 1 - bit];
  }
  for (word = 0; word < c->slots; word++) {
    for (s = 0; s < 2; s++) {
      symbol->gamma[s][word] = metric[apz_edge_slot(m, s, word)] + prior_sum[word];
    }
  }

  /* super gammas, ascending word */
  for (s = 0; s < 2; s++) {
    for (next = 0; next < 2; next++) {
      int count = 0;
      for (word = 0; word < c->slots; word++) {
        if (apz_parity(word) == (s ^ next)) {
          leaves[count++] = symbol->gamma[s][word];
        }
      }
      symbol->super_gamma[s][next] = apz_maxstar_tree(leaves, count);
    }
  }
}

static int inner_alpha_step(const struct inner_symbol *symbol, int alpha, int width) {
  const int(*sg)[2] = symbol->super_gamma;
  int a0 = apz_maxstar_fixed(sg[0][0], alpha + sg[1][0]);
  int a1 = apz_maxstar_fixed(sg[0][1], alpha + sg[1][1]);
  return apz_sat(a1 - a0, width);
}

static int inner_beta_step(const struct inner_symbol *symbol, int beta, int width) {
  const int(*sg)[2] = symbol->super_gamma;
  int b0 = apz_maxstar_fixed(sg[0][0], sg[0][1] + beta);
  int b1 = apz_maxstar_fixed(sg[1][0], sg[1][1] + beta);
  return apz_sat(b1 - b0, width);
}

static void inner_extrinsic(const struct apz_context *c, int k, const struct inner_symbol *symbol,
                            int alpha, int beta, int8_t *memory) {
  int m = c->m_log2;
  int leaves[2][2 * APZ_MAX_SLOTS];
  int value[2][APZ_MAX_SLOTS];
  int word;
  int i;
  int s;

  for (word = 0; word < c->slots; word++) {
    int parity = apz_parity(word);
    for (s = 0; s < 2; s++) {
      int alpha_s = s ? alpha : 0;
      int beta_next = (s ^ parity) ? beta : 0;
      value[s][word] = alpha_s + symbol->gamma[s][word] + beta_next;
    }
  }

  for (i = 0; i < m; i++) {
    int count[2] = {0, 0};
    int app;
    for (word = 0; word < c->slots; word++) {
      int bit = (word >> (m - 1 - i)) & 1;
      leaves[bit][count[bit]++] = value[0][word];
      leaves[bit][count[bit]++] = value[1][word];
    }
    app = apz_maxstar_tree(leaves[1], count[1]) - apz_maxstar_tree(leaves[0], count[0]);
    memory[m * k + i] = (int8_t)apz_sat(app - symbol->prior[i], c->llr_w);
  }
}

void apz_fixed_inner_pass(struct apz_context *c, int p) {
  int round = (p - 1) / 2;
  int boundaries = c->symbols + 1;
  int sat = (1 << (c->sm_w - 1)) - 1;
  const int8_t *prior = p == 1 ? NULL : &c->ext[(p - 1) * APZ_CODED_BITS];
  int8_t *memory = &c->ext[p * APZ_CODED_BITS];
  int16_t *alpha_now = &c->inner_alpha[round * boundaries];
  int16_t *beta_now = &c->inner_beta[round * boundaries];
  const int16_t *alpha_before = round ? &c->inner_alpha[(round - 1) * boundaries] : NULL;
  const int16_t *beta_before = round ? &c->inner_beta[(round - 1) * boundaries] : NULL;
  int segments = c->slots <= 64 ? 64 / c->slots : 1;
  int length = c->symbols / segments;
  int window_alpha[APZ_WIN_LEN + 1];
  struct inner_symbol window_symbols[APZ_WIN_LEN];
  int segment;

  memset(memory, UNWRITTEN, APZ_CODED_BITS);
  alpha_now[0] = (int16_t)-sat;
  beta_now[c->symbols] = 0;

  /*
   * Segments run in lockstep in hardware. The last one is modelled first
   * because a segment end takes the beta of the current pass from the first
   * window of the following segment.
   */
  for (segment = segments - 1; segment >= 0; segment--) {
    int start = segment * length;
    int end = start + length;
    int alpha;
    int window;

    if (start == 0) {
      alpha = -sat;
    } else {
      alpha = alpha_before ? alpha_before[start] : 0;
    }

    for (window = start; window < end; window += c->win_len) {
      int window_end = window + c->win_len < end ? window + c->win_len : end;
      int beta;
      int k;

      /* forward */
      window_alpha[0] = alpha;
      for (k = window; k < window_end; k++) {
        inner_symbol_load(c, k, prior, &window_symbols[k - window]);
        alpha = inner_alpha_step(&window_symbols[k - window], alpha, c->sm_w);
        window_alpha[k - window + 1] = alpha;
        alpha_now[k + 1] = (int16_t)alpha;
      }

      /* beta boundary */
      if (window_end == c->symbols) {
        beta = 0;
      } else if (window_end == end) {
        beta = beta_now[window_end];
      } else {
        beta = beta_before ? beta_before[window_end] : 0;
      }

      /* backward and extrinsics */
      for (k = window_end - 1; k >= window; k--) {
        const struct inner_symbol *symbol = &window_symbols[k - window];
        inner_extrinsic(c, k, symbol, window_alpha[k - window], beta, memory);
        beta = inner_beta_step(symbol, beta, c->sm_w);
        beta_now[k] = (int16_t)beta;
      }
    }
  }
}

/* outer SISO */

static int outer_c0(int state, int u) {
  return u ^ (state & 1);
}

static int outer_c1(int state, int u) {
  return u ^ (state >> 1) ^ (state & 1);
}

static int outer_next(int state, int u) {
  return 2 * u + (state >> 1);
}

struct outer_step {
  int prior0;
  int prior1;
  int gamma[4][2];
};

static void outer_step_load(const struct apz_context *c, int t, const int8_t *memory,
                            struct outer_step *step) {
  int state;
  int u;
  step->prior0 = c->step_x0[t] >= 0 ? memory[apz_pi(c->step_x0[t])] : 0;
  step->prior1 = memory[apz_pi(c->step_x1[t])];
  for (state = 0; state < 4; state++) {
    for (u = 0; u < 2; u++) {
      step->gamma[state][u] = outer_c0(state, u) * step->prior0 + outer_c1(state, u) * step->prior1;
    }
  }
}

static void outer_alpha_step(const struct outer_step *step, int *alpha, int width) {
  int metric[4];
  int next;
  for (next = 0; next < 4; next++) {
    int u = next >> 1;
    int from = 2 * (next & 1);
    metric[next] = apz_maxstar_fixed(alpha[from] + step->gamma[from][u],
                                     alpha[from + 1] + step->gamma[from + 1][u]);
  }
  alpha[0] = 0;
  for (next = 1; next < 4; next++) {
    alpha[next] = apz_sat(metric[next] - metric[0], width);
  }
}

static void outer_beta_step(const struct outer_step *step, int *beta, int width) {
  int metric[4];
  int state;
  for (state = 0; state < 4; state++) {
    metric[state] = apz_maxstar_fixed(step->gamma[state][0] + beta[outer_next(state, 0)],
                                      step->gamma[state][1] + beta[outer_next(state, 1)]);
  }
  beta[0] = 0;
  for (state = 1; state < 4; state++) {
    beta[state] = apz_sat(metric[state] - metric[0], width);
  }
}

/* difference P(1) - P(0) over the eight edges split by one of u, c0, c1 */
static int outer_app(const int *value, int which) {
  int leaves[2][4];
  int count[2] = {0, 0};
  int state;
  int u;
  for (state = 0; state < 4; state++) {
    for (u = 0; u < 2; u++) {
      int bit = which == 0 ? u : which == 1 ? outer_c0(state, u) : outer_c1(state, u);
      leaves[bit][count[bit]++] = value[2 * state + u];
    }
  }
  return apz_maxstar_tree(leaves[1], 4) - apz_maxstar_tree(leaves[0], 4);
}

static void outer_extrinsic(const struct apz_context *c, int t, const struct outer_step *step,
                            const int *alpha, const int *beta, int8_t *memory, uint8_t *decision) {
  int value[8];
  int state;
  int u;
  for (state = 0; state < 4; state++) {
    for (u = 0; u < 2; u++) {
      value[2 * state + u] = alpha[state] + step->gamma[state][u] + beta[outer_next(state, u)];
    }
  }
  if (c->step_x0[t] >= 0) {
    memory[apz_pi(c->step_x0[t])] = (int8_t)apz_sat(outer_app(value, 1) - step->prior0, c->llr_w);
  }
  memory[apz_pi(c->step_x1[t])] = (int8_t)apz_sat(outer_app(value, 2) - step->prior1, c->llr_w);
  decision[t] = outer_app(value, 0) > 0;
}

void apz_fixed_outer_pass(struct apz_context *c, int p) {
  int round = p / 2 - 1;
  int steps = c->info_bits;
  int stride = 4 * (steps + 1);
  int sat = (1 << (c->sm_w - 1)) - 1;
  const int8_t *prior = &c->ext[(p - 1) * APZ_CODED_BITS];
  int8_t *memory = &c->ext[p * APZ_CODED_BITS];
  uint8_t *decision = &c->decision[round * APZ_MAX_INFO_BITS];
  int16_t *alpha_now = &c->outer_alpha[round * stride];
  int16_t *beta_now = &c->outer_beta[round * stride];
  const int16_t *alpha_before = round ? &c->outer_alpha[(round - 1) * stride] : NULL;
  const int16_t *beta_before = round ? &c->outer_beta[(round - 1) * stride] : NULL;
  int length = (steps + c->n_outer - 1) / c->n_outer;
  int window_alpha[APZ_WIN_LEN + 1][4];
  struct outer_step step;
  int segment;
  int s;

  memset(memory, UNWRITTEN, APZ_CODED_BITS);
  for (s = 0; s < 4; s++) {
    alpha_now[s] = (int16_t)(s ? -sat : 0);
    beta_now[4 * steps + s] = (int16_t)(s ? -sat : 0);
  }

  /* last segment first, as for the inner pass */
  for (segment = c->n_outer - 1; segment >= 0; segment--) {
    int start = segment * length;
    int end = start + length < steps ? start + length : steps;
    int alpha[4];
    int window;

    for (s = 0; s < 4; s++) {
      if (start == 0) {
        alpha[s] = s ? -sat : 0;
      } else {
        alpha[s] = alpha_before ? alpha_before[4 * start + s] : 0;
      }
    }

    for (window = start; window < end; window += c->win_len) {
      int window_end = window + c->win_len < end ? window + c->win_len : end;
      int beta[4];
      int t;

      /* forward */
      memcpy(window_alpha[0], alpha, sizeof(alpha));
      for (t = window; t < window_end; t++) {
        outer_step_load(c, t, prior, &step);
        outer_alpha_step(&step, alpha, c->sm_w);
        memcpy(window_alpha[t - window + 1], alpha, sizeof(alpha));
        for (s = 0; s < 4; s++) {
          alpha_now[4 * (t + 1) + s] = (int16_t)alpha[s];
        }
      }

      /* beta boundary */
      for (s = 0; s < 4; s++) {
        if (window_end == steps) {
          beta[s] = s ? -sat : 0;
        } else if (window_end == end) {
          beta[s] = beta_now[4 * window_end + s];
        } else {
          beta[s] = beta_before ? beta_before[4 * window_end + s] : 0;
        }
      }

      /* backward, extrinsics and decisions */
      for (t = window_end - 1; t >= window; t--) {
        outer_step_load(c, t, prior, &step);
        outer_extrinsic(c, t, &step, window_alpha[t - window], beta, memory, decision);
        outer_beta_step(&step, beta, c->sm_w);
        for (s = 0; s < 4; s++) {
          beta_now[4 * t + s] = (int16_t)beta[s];
        }
      }
    }
  }

  c->crc_pass[round] = (uint8_t)apz_crc_check(decision, steps);
}
