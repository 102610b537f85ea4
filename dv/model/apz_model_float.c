#include <math.h>
#include <stdlib.h>

#include "apz_model_internal.h"

#define IMPOSSIBLE (-1e30)

static double logadd(double a, double b) {
  double high = a > b ? a : b;
  double diff = a > b ? a - b : b - a;
  return high + log1p(exp(-diff));
}

struct float_state {
  double *channel;
  double *alpha;
  double *memory;
  double (*outer_alpha)[4];
};

static void float_inner_gammas(const struct apz_context *c, const struct float_state *f, int k,
                               const double *prior, double gamma[2][APZ_MAX_SLOTS]) {
  int m = c->m_log2;
  int word;
  int i;
  for (word = 0; word < c->slots; word++) {
    double prior_sum = 0.0;
    for (i = 0; i < m; i++) {
      if ((word >> (m - 1 - i)) & 1) {
        prior_sum += prior[i];
      }
    }
    gamma[0][word] = f->channel[k * c->slots + apz_edge_slot(m, 0, word)] + prior_sum;
    gamma[1][word] = f->channel[k * c->slots + apz_edge_slot(m, 1, word)] + prior_sum;
  }
}

static void float_inner_pass(const struct apz_context *c, struct float_state *f, int first) {
  int m = c->m_log2;
  double gamma[2][APZ_MAX_SLOTS];
  double zero[APZ_MAX_M_LOG2] = {0};
  double value[2][APZ_MAX_SLOTS];
  double beta[2] = {0.0, 0.0};
  int k;
  int word;
  int s;
  int i;

  /* forward from state 0 */
  f->alpha[0] = 0.0;
  f->alpha[1] = IMPOSSIBLE;
  for (k = 0; k < c->symbols; k++) {
    const double *prior = first ? zero : &f->memory[m * k];
    double next[2] = {IMPOSSIBLE, IMPOSSIBLE};
    float_inner_gammas(c, f, k, prior, gamma);
    for (s = 0; s < 2; s++) {
      for (word = 0; word < c->slots; word++) {
        int to = s ^ apz_parity(word);
        next[to] = logadd(next[to], f->alpha[2 * k + s] + gamma[s][word]);
      }
    }
    f->alpha[2 * k + 2] = 0.0;
    f->alpha[2 * k + 3] = next[1] - next[0];
  }

  /* backward from an unknown end state, with extrinsics */
  for (k = c->symbols - 1; k >= 0; k--) {
    double *prior_write = &f->memory[m * k];
    double prior[APZ_MAX_M_LOG2];
    double peak = IMPOSSIBLE;
    double linear[APZ_MAX_M_LOG2][2];
    double next[2] = {IMPOSSIBLE, IMPOSSIBLE};

    for (i = 0; i < m; i++) {
      prior[i] = first ? 0.0 : prior_write[i];
    }
    float_inner_gammas(c, f, k, prior, gamma);

    for (word = 0; word < c->slots; word++) {
      int parity = apz_parity(word);
      for (s = 0; s < 2; s++) {
        value[s][word] = f->alpha[2 * k + s] + gamma[s][word] + beta[s ^ parity];
        if (value[s][word] > peak) {
          peak = value[s][word];
        }
        next[s] = logadd(next[s], gamma[s][word] + beta[s ^ parity]);
      }
    }

    /* linear sums, with a log-domain fallback where they underflow */
    for (i = 0; i < m; i++) {
      linear[i][0] = 0.0;
      linear[i][1] = 0.0;
    }
    for (word = 0; word < c->slots; word++) {
      double weight = exp(value[0][word] - peak) + exp(value[1][word] - peak);
      for (i = 0; i < m; i++) {
        linear[i][(word >> (m - 1 - i)) & 1] += weight;
      }
    }
    for (i = 0; i < m; i++) {
      double app[2];
      int bit;
      for (bit = 0; bit < 2; bit++) {
        if (linear[i][bit] > 1e-280) {
          app[bit] = log(linear[i][bit]) + peak;
        } else {
          app[bit] = IMPOSSIBLE;
          for (word = 0; word < c->slots; word++) {
            if (((word >> (m - 1 - i)) & 1) == bit) {
              app[bit] = logadd(app[bit], logadd(value[0][word], value[1][word]));
            }
          }
        }
      }
      prior_write[i] = app[1] - app[0] - prior[i];
    }

    beta[0] = 0.0;
    beta[1] = next[1] - next[0];
  }
}

static int float_c0(int state, int u) {
  return u ^ (state & 1);
}

static int float_c1(int state, int u) {
  return u ^ (state >> 1) ^ (state & 1);
}

static int float_next(int state, int u) {
  return 2 * u + (state >> 1);
}

static void float_outer_gammas(const struct apz_context *c, const struct float_state *f, int t,
                               double *prior0, double *prior1, double gamma[4][2]) {
  int state;
  int u;
  *prior0 = c->step_x0[t] >= 0 ? f->memory[apz_pi(c->step_x0[t])] : 0.0;
  *prior1 = f->memory[apz_pi(c->step_x1[t])];
  for (state = 0; state < 4; state++) {
    for (u = 0; u < 2; u++) {
      gamma[state][u] = float_c0(state, u) * *prior0 + float_c1(state, u) * *prior1;
    }
  }
}

static int float_outer_pass(struct apz_context *c, struct float_state *f) {
  int steps = c->info_bits;
  double gamma[4][2];
  double beta[4] = {0.0, IMPOSSIBLE, IMPOSSIBLE, IMPOSSIBLE};
  double prior0;
  double prior1;
  int t;
  int s;
  int u;

  /* forward from state 0 */
  f->outer_alpha[0][0] = 0.0;
  for (s = 1; s < 4; s++) {
    f->outer_alpha[0][s] = IMPOSSIBLE;
  }
  for (t = 0; t < steps; t++) {
    double next[4] = {IMPOSSIBLE, IMPOSSIBLE, IMPOSSIBLE, IMPOSSIBLE};
    float_outer_gammas(c, f, t, &prior0, &prior1, gamma);
    for (s = 0; s < 4; s++) {
      for (u = 0; u < 2; u++) {
        next[float_next(s, u)] =
            logadd(next[float_next(s, u)], f->outer_alpha[t][s] + gamma[s][u]);
      }
    }
    for (s = 0; s < 4; s++) {
      f->outer_alpha[t + 1][s] = next[s] - next[0];
    }
  }

  /* backward to state 0 at the end, with extrinsics and decisions */
  for (t = steps - 1; t >= 0; t--) {
    double app[3][2];
    double next[4] = {IMPOSSIBLE, IMPOSSIBLE, IMPOSSIBLE, IMPOSSIBLE};
    int which;
    float_outer_gammas(c, f, t, &prior0, &prior1, gamma);
    for (which = 0; which < 3; which++) {
      app[which][0] = IMPOSSIBLE;
      app[which][1] = IMPOSSIBLE;
    }
    for (s = 0; s < 4; s++) {
      for (u = 0; u < 2; u++) {
        double edge = gamma[s][u] + beta[float_next(s, u)];
        double value = f->outer_alpha[t][s] + edge;
        app[0][u] = logadd(app[0][u], value);
        app[1][float_c0(s, u)] = logadd(app[1][float_c0(s, u)], value);
        app[2][float_c1(s, u)] = logadd(app[2][float_c1(s, u)], value);
        next[s] = logadd(next[s], edge);
      }
    }
    if (c->step_x0[t] >= 0) {
      f->memory[apz_pi(c->step_x0[t])] = app[1][1] - app[1][0] - prior0;
    }
    f->memory[apz_pi(c->step_x1[t])] = app[2][1] - app[2][0] - prior1;
    c->float_decision[t] = app[0][1] - app[0][0] > 0.0;
    for (s = 0; s < 4; s++) {
      beta[s] = next[s] - next[0];
    }
  }
  return apz_crc_check(c->float_decision, steps);
}

/*
 * The slot llr sums the enabled apertures, each with its own rates. An
 * observed count k adds k ln(1 + Ks/Kb) and an erased slot adds Ks, the term
 * -Ks that every observed slot shares being dropped.
 */
int apz_float_decode(struct apz_context *c, int iter_limit, int early_stop) {
  struct float_state f;
  double per_photon[APZ_APERTURES];
  int iteration;
  int k;
  int slot;
  int a;

  f.channel = (double *)malloc(sizeof(double) * c->symbols * c->slots);
  f.alpha = (double *)malloc(sizeof(double) * 2 * (c->symbols + 1));
  f.memory = (double *)calloc(APZ_CODED_BITS, sizeof(double));
  f.outer_alpha = (double(*)[4])malloc(sizeof(double) * 4 * (c->info_bits + 1));
  if (!f.channel || !f.alpha || !f.memory || !f.outer_alpha) {
    apz_fail("apz_m_decode_float", "out of memory");
  }

  for (a = 0; a < APZ_APERTURES; a++) {
    per_photon[a] = c->kb[a] > 0.0 ? log(1.0 + c->ks[a] / c->kb[a]) : 0.0;
  }
  for (k = 0; k < c->symbols; k++) {
    int base = (c->marker_beats + k * c->beats_per_symbol) * APZ_LANES;
    for (slot = 0; slot < c->slots; slot++) {
      double llr = 0.0;
      for (a = 0; a < APZ_APERTURES; a++) {
        int erased;
        int count;
        if (!((c->ap_mask >> a) & 1)) {
          continue;
        }
        count = apz_rx_at(c, a, base + slot, &erased);
        llr += erased ? c->ks[a] : count * per_photon[a];
      }
      f.channel[k * c->slots + slot] = llr;
    }
  }

  for (iteration = 1; iteration <= iter_limit; iteration++) {
    float_inner_pass(c, &f, iteration == 1);
    c->float_crc = float_outer_pass(c, &f);
    if (early_stop && c->float_crc) {
      break;
    }
  }
  c->float_done = 1;

  free(f.channel);
  free(f.alpha);
  free(f.memory);
  free(f.outer_alpha);
  return iteration > iter_limit ? iter_limit : iteration;
}
