#include <stdio.h>
#include <stdlib.h>

#include "apz_model.h"

#define M_LOG2 4
#define NZ_MAX 4
#define LLR_W 7
#define N_OUTER 8
#define WIN_LEN 32
#define PULSE 15
#define SCALE 64
#define ERASE 120
#define STEPS 7560
#define CODED 15120
#define FIRST_STEP 100
#define LAST_STEP 7400
#define CLEAR_MARGIN 8
#define SHOWN 6

static int passed;
static int failed;

static void check(int ok, const char *what, int value) {
  if (ok) {
    passed++;
  } else {
    failed++;
    printf("FAIL %s (%d)\n", what, value);
  }
}

static int sat(int value, int width) {
  int limit = (1 << (width - 1)) - 1;
  return value > limit ? limit : (value < -limit ? -limit : value);
}

static int maxstar(int a, int b) {
  static const int lut[21] = {6, 5, 5, 4, 4, 3, 3, 3, 3, 2, 2, 2, 2, 1, 1, 1, 1, 1, 1, 1, 1};
  int d = a > b ? a - b : b - a;
  return (a > b ? a : b) + (d < 21 ? lut[d] : 0);
}

static int gamma_of(int state, int u, int l0, int l1, int *c0, int *c1) {
  int u1 = state >> 1;
  int u2 = state & 1;
  *c0 = u ^ u2;
  *c1 = u ^ u1 ^ u2;
  return *c0 * l0 + *c1 * l1;
}

/*
 * First outer pass at rate 1/2, written from the specification's outer SISO, windows and
 * initial values: alpha at a segment start other than the trellis start and beta at a window end
 * inside a segment are unknown, beta at a segment end comes from the next segment's first window.
 */
static void outer_first_pass(const int *prior, int sm_w, int *ext) {
  static int alpha[STEPS + 1][4];
  static int beta[STEPS + 1][4];
  int known = -((1 << (sm_w - 1)) - 1);
  int seg_len = (STEPS + N_OUTER - 1) / N_OUTER;
  int e;
  int t;
  int s;

  for (e = N_OUTER - 1; e >= 0; e--) {
    int start = e * seg_len;
    int end = (e + 1) * seg_len < STEPS ? (e + 1) * seg_len : STEPS;
    int w;

    alpha[start][0] = 0;
    for (s = 1; s < 4; s++) alpha[start][s] = start == 0 ? known : 0;
    for (t = start; t < end; t++) {
      int l0 = prior[apz_m_qpp(2 * t)];
      int l1 = prior[apz_m_qpp(2 * t + 1)];
      int next[4];
      int have[4] = {0, 0, 0, 0};
      for (s = 0; s < 4; s++) {
        int u;
        for (u = 0; u < 2; u++) {
          int c0;
          int c1;
          int to = 2 * u + (s >> 1);
          int value = alpha[t][s] + gamma_of(s, u, l0, l1, &c0, &c1);
          next[to] = have[to] ? maxstar(next[to], value) : value;
          have[to] = 1;
        }
      }
      alpha[t + 1][0] = 0;
      for (s = 1; s < 4; s++) alpha[t + 1][s] = sat(next[s] - next[0], sm_w);
    }

    for (w = start; w < end; w += WIN_LEN) {
      int w_end = w + WIN_LEN < end ? w + WIN_LEN : end;
      /* a segment end keeps what the next segment's first window left there */
      beta[w_end][0] = 0;
      for (s = 1; s < 4; s++) {
        if (w_end == STEPS) {
          beta[w_end][s] = known;
        } else if (w_end != end) {
          beta[w_end][s] = 0;
        }
      }
      for (t = w_end - 1; t >= w; t--) {
        int l0 = prior[apz_m_qpp(2 * t)];
        int l1 = prior[apz_m_qpp(2 * t + 1)];
        int b[4];
        int state_beta[4];
        int app[2][2];
        int n0[2] = {0, 0};
        int n1[2] = {0, 0};
        int v[8];
        int c0s[8];
        int c1s[8];
        for (s = 0; s < 4; s++) {
          int u;
          for (u = 0; u < 2; u++) {
            int to = 2 * u + (s >> 1);
            int g = gamma_of(s, u, l0, l1, &c0s[2 * s + u], &c1s[2 * s + u]);
            v[2 * s + u] = alpha[t][s] + g + beta[t + 1][to];
            b[u] = g + beta[t + 1][to];
          }
          state_beta[s] = maxstar(b[0], b[1]);
        }
        /* extrinsics from the four-leaf trees in edge order */
        {
          int leaves0[2][4];
          int leaves1[2][4];
          int i;
          for (i = 0; i < 8; i++) {
            leaves0[c0s[i]][n0[c0s[i]]++] = v[i];
            leaves1[c1s[i]][n1[c1s[i]]++] = v[i];
          }
          for (i = 0; i < 2; i++) {
            app[0][i] = maxstar(maxstar(leaves0[i][0], leaves0[i][1]),
                               maxstar(leaves0[i][2], leaves0[i][3]));
            app[1][i] = maxstar(maxstar(leaves1[i][0], leaves1[i][1]),
                               maxstar(leaves1[i][2], leaves1[i][3]));
          }
          ext[apz_m_qpp(2 * t)] = sat(app[0][1] - app[0][0] - l0, LLR_W);
          ext[apz_m_qpp(2 * t + 1)] = sat(app[1][1] - app[1][0] - l1, LLR_W);
        }
        beta[t][0] = 0;
        for (s = 1; s < 4; s++) {
          beta[t][s] = sat(state_beta[s] - state_beta[0], sm_w);
        }
      }
    }
  }
}

struct model_run {
  int inner[CODED];
  int outer[CODED];
};

/* one model iteration on a clean, strong channel carrying a frame of all-one user bytes */
static void model_iteration(int sm_w, struct model_run *r) {
  int h = apz_m_new(M_LOG2, 0, NZ_MAX, LLR_W, sm_w, N_OUTER, WIN_LEN);
  int bytes;
  int i;
  int y;

  if (h < 0) {
    printf("FAIL model context at SM_W = %d\n", sm_w);
    exit(1);
  }
  bytes = apz_m_data_bytes(h);
  for (i = 0; i < bytes; i++) apz_m_set_data_byte(h, i, 0xFF);
  apz_m_encode(h);
  for (i = FIRST_STEP; i <= LAST_STEP; i++) {
    if (apz_m_coded_bit(h, 2 * i) != 0 || apz_m_coded_bit(h, 2 * i + 1) != 1) {
      printf("FAIL coded bits of step %d are not c0 = 0, c1 = 1\n", i);
      failed++;
    }
  }
  apz_m_channel_clean(h, PULSE);
  apz_m_dec_init(h, SCALE, ERASE);
  apz_m_dec_pass(h);
  apz_m_dec_pass(h);
  for (y = 0; y < CODED; y++) {
    r->inner[y] = apz_m_ext(h, 1, y);
    r->outer[y] = apz_m_ext(h, 2, y);
  }
  apz_m_free(h);
}

/* interior steps whose own priors and those of their neighbours are at full scale */
static int clean_step(const int *prior, int t) {
  int full = (1 << (LLR_W - 1)) - 1;
  int d;
  for (d = -2; d <= 2; d++) {
    if (prior[apz_m_qpp(2 * (t + d))] != -full || prior[apz_m_qpp(2 * (t + d) + 1)] != full) {
      return 0;
    }
  }
  return 1;
}

static void summary(const char *label, const int *prior, const int *ext, int *min, int *max,
                    int *zero, int *count) {
  int t;
  int i;
  *min = 1 << 20;
  *max = -(1 << 20);
  *zero = 0;
  *count = 0;
  for (t = FIRST_STEP; t <= LAST_STEP; t++) {
    int value = ext[apz_m_qpp(2 * t + 1)];
    if (prior != NULL && !clean_step(prior, t)) continue;
    (*count)++;
    *min = value < *min ? value : *min;
    *max = value > *max ? value : *max;
    *zero += value == 0;
  }
  printf("%-44s c1 extrinsic min %3d max %3d, %4d of %4d zero; steps", label, *min, *max, *zero,
         *count);
  for (i = 0; i < SHOWN; i++) {
    t = 1000 + i;
    printf(" %d:%d", t, ext[apz_m_qpp(2 * t + 1)]);
  }
  printf("\n");
}

int main(void) {
  static struct model_run wide;
  static struct model_run narrow;
  static int ext8[CODED];
  static int ext5[CODED];
  static int ext5_own[CODED];
  int full = (1 << (LLR_W - 1)) - 1;
  int clean = 0;
  int mismatch8 = 0;
  int mismatch5 = 0;
  int min;
  int max;
  int zero;
  int count;
  int t;
  int y;

  printf("rate 1/2, M = 16, user bytes 0xFF, clean channel (pulse %d), SCALE %d, LLR_W %d, "
         "steps %d to %d, first iteration\n",
         PULSE, SCALE, LLR_W, FIRST_STEP, LAST_STEP);
  model_iteration(8, &wide);
  model_iteration(5, &narrow);

  /* inner extrinsics of the run at full scale with SM_W = 8 */
  for (t = FIRST_STEP; t <= LAST_STEP; t++) clean += clean_step(wide.inner, t);
  printf("SM_W = 8 inner pass: %d of %d steps with c0 and c1 priors at -%d and +%d\n", clean,
         LAST_STEP - FIRST_STEP + 1, full, full);
  check(clean > (LAST_STEP - FIRST_STEP + 1) * 9 / 10, "inner extrinsics at full scale", clean);

  /* the outer pass written here against the model, at both widths */
  outer_first_pass(wide.inner, 8, ext8);
  outer_first_pass(narrow.inner, 5, ext5_own);
  for (y = 0; y < CODED; y++) {
    mismatch8 += ext8[y] != wide.outer[y];
    mismatch5 += ext5_own[y] != narrow.outer[y];
  }
  printf("outer pass from the specification against the model: %d (SM_W = 8) and %d (SM_W = 5) "
         "of %d extrinsics differ\n",
         mismatch8, mismatch5, CODED);
  check(mismatch8 == 0, "outer pass matches the model at SM_W = 8", mismatch8);
  check(mismatch5 == 0, "outer pass matches the model at SM_W = 5", mismatch5);

  /* the same full-scale priors through outer metrics of 8 and 5 bits */
  outer_first_pass(wide.inner, 5, ext5);
  summary("model, SM_W = 8:", wide.inner, wide.outer, &min, &max, &zero, &count);
  check(count > 0 && min >= CLEAR_MARGIN, "c1 extrinsics clearly positive at SM_W = 8", min);
  summary("full-scale priors, outer SM_W = 5:", wide.inner, ext5, &min, &max, &zero, &count);
  check(count > 0 && min == 0 && max == 0, "c1 extrinsics collapse to 0 at SM_W = 5", max);
  summary("model, SM_W = 5 in both SISOs (all steps):", NULL, narrow.outer, &min, &max, &zero,
          &count);

  printf("%d passed, %d failed\n", passed, failed);
  return failed != 0 || passed == 0;
}
