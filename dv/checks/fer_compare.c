#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

#include "apz_model.h"

#define NZ_MAX 4
#define LLR_W 7
#define SM_W 8
#define N_OUTER 8
#define WIN_LEN 32
#define ITER_LIMIT 16
#define KB_MILLI 1
#define TARGET_FER 1e-2
#define TARGET_GAP_DB 0.2
#define STEP_DB 0.1
#define MAX_POINTS 16
#define ENOUGH_ERRORS 50
#define BRACKET_FER 0.1

struct point {
  double db;
  int ks_milli;
  int frames;
  int fixed_errors;
  int float_errors;
  int fixed_only;
  int float_only;
  int overflowed;
  double fixed_iterations;
  double float_iterations;
};

struct order {
  int m_log2;
  double start_db;
  int max_frames;
};

static double seconds(void) {
  return (double)clock() / CLOCKS_PER_SEC;
}

/* log of the binomial pmf, for the exact confidence bounds */
static double binomial_tail_ge(int n, int k, double p) {
  double sum = 0.0;
  int i;
  if (k <= 0) return 1.0;
  for (i = k; i <= n; i++) {
    sum += exp(lgamma(n + 1.0) - lgamma(i + 1.0) - lgamma(n - i + 1.0) + i * log(p) +
               (n - i) * log1p(-p));
  }
  return sum;
}

/* clopper-pearson 95% interval by bisection */
static double cp_bound(int n, int k, int upper) {
  double lo = 0.0;
  double hi = 1.0;
  int it;
  if (!upper && k == 0) return 0.0;
  if (upper && k == n) return 1.0;
  for (it = 0; it < 60; it++) {
    double mid = 0.5 * (lo + hi);
    /* upper: P(X <= k | mid) = 0.025; lower: P(X >= k | mid) = 0.025 */
    double tail = upper ? 1.0 - binomial_tail_ge(n, k + 1, mid) : binomial_tail_ge(n, k, mid);
    if (upper ? (tail > 0.025) : (tail < 0.025)) {
      lo = mid;
    } else {
      hi = mid;
    }
  }
  return 0.5 * (lo + hi);
}

/* an overflowed symbol has more than NZ_MAX nonzero observed slots, the pulse slot included */
static double overflow_per_codeword(int m_log2, double ks, double kb) {
  int slots = 1 << m_log2;
  int symbols = 15120 / m_log2;
  double q_empty = 1.0 - exp(-kb);
  double q_pulse = 1.0 - exp(-(ks + kb));
  double p_more[2] = {0.0, 0.0};
  double symbol;
  int others = slots - 1;
  int j;
  for (j = 0; j <= others; j++) {
    double pmf = exp(lgamma(others + 1.0) - lgamma(j + 1.0) - lgamma(others - j + 1.0) +
                     j * log(q_empty) + (others - j) * log1p(-q_empty));
    if (j > NZ_MAX) p_more[0] += pmf;
    if (j + 1 > NZ_MAX) p_more[1] += pmf;
  }
  symbol = (1.0 - q_pulse) * p_more[0] + q_pulse * p_more[1];
  return -expm1(symbols * log1p(-symbol));
}

static void run_point(int h, int m_log2, struct point *pt, int max_frames) {
  int scale = apz_m_nominal_scale(pt->ks_milli, KB_MILLI);
  int erase = apz_m_nominal_erase(pt->ks_milli);
  long fixed_iterations = 0;
  long float_iterations = 0;
  int i;
  pt->frames = 0;
  pt->fixed_errors = pt->float_errors = pt->fixed_only = pt->float_only = pt->overflowed = 0;
  for (i = 0; i < max_frames; i++) {
    int iterations;
    int fixed_bad;
    int float_bad;
    int overflow;
    apz_m_data_random(h, 1 + i);
    apz_m_encode(h);
    apz_m_channel(h, 1000003 * m_log2 + 7919 * pt->ks_milli + i, pt->ks_milli, KB_MILLI, 0, 0);
    apz_m_dec_init(h, scale, erase);
    iterations = apz_m_decode(h, ITER_LIMIT, 1);
    fixed_iterations += iterations;
    overflow = apz_m_cs_ovf_count(h) != 0;
    fixed_bad = apz_m_dec_bit_errors(h, 2 * iterations) != 0 || overflow;
    float_iterations += apz_m_decode_float(h, pt->ks_milli, KB_MILLI, ITER_LIMIT, 1);
    float_bad = apz_m_float_bit_errors(h) != 0;
    pt->frames++;
    pt->overflowed += overflow;
    pt->fixed_errors += fixed_bad;
    pt->float_errors += float_bad;
    pt->fixed_only += fixed_bad && !float_bad;
    pt->float_only += float_bad && !fixed_bad;
    if (pt->fixed_errors >= ENOUGH_ERRORS && pt->float_errors >= ENOUGH_ERRORS) break;
  }
  pt->fixed_iterations = (double)fixed_iterations / pt->frames;
  pt->float_iterations = (double)float_iterations / pt->frames;
}

/* Ks in dB where the error rate crosses the target, log-linear between grid points */
static double crossing(const struct point *pts, int n, int which, int bound) {
  int i;
  for (i = n - 1; i > 0; i--) {
    const struct point *a = &pts[i];
    const struct point *b = &pts[i - 1];
    int ea = which ? a->float_errors : a->fixed_errors;
    int eb = which ? b->float_errors : b->fixed_errors;
    double fa = bound ? cp_bound(a->frames, ea, bound > 0) : (double)ea / a->frames;
    double fb = bound ? cp_bound(b->frames, eb, bound > 0) : (double)eb / b->frames;
    if (fa <= 0.0) fa = 0.5 / a->frames;
    if (fb <= 0.0) fb = 0.5 / b->frames;
    if (fa <= TARGET_FER && fb > TARGET_FER) {
      return b->db + (a->db - b->db) * (log10(fb) - log10(TARGET_FER)) / (log10(fb) - log10(fa));
    }
  }
  return NAN;
}

int main(int argc, char **argv) {
  static const struct order orders[2] = {{4, -0.2, 600}, {6, 0.0, 250}};
  double frame_scale = 1.0;
  double start = seconds();
  int failures = 0;
  int checks = 0;
  int only_m = 0;
  int o;

  /* optional arguments: a factor on the frame counts, and one PPM order to run alone */
  if (argc > 1) frame_scale = atof(argv[1]);
  if (argc > 2) only_m = atoi(argv[2]);
  printf("fixed point against floating point, rate 1/2, Kb = %.3f, iteration limit %d with CRC "
         "stop, NZ_MAX %d, LLR_W %d, SM_W %d, N_OUTER %d\n",
         KB_MILLI / 1000.0, ITER_LIMIT, NZ_MAX, LLR_W, SM_W, N_OUTER);
  for (o = 0; o < 2; o++) {
    struct point pts[MAX_POINTS];
    struct point sorted[MAX_POINTS];
    int m_log2 = orders[o].m_log2;
    int max_frames = (int)(orders[o].max_frames * frame_scale);
    int h = apz_m_new(m_log2, 0, NZ_MAX, LLR_W, SM_W, N_OUTER, WIN_LEN);
    int n = 0;
    int i;
    double fixed_db[3];
    double float_db[3];

    if (only_m != 0 && only_m != 1 << m_log2) {
      apz_m_free(h);
      continue;
    }

    /* walk down from the start until both decoders fail often enough to bracket the target */
    while (n < MAX_POINTS) {
      struct point *pt = &pts[n];
      pt->db = orders[o].start_db - STEP_DB * n;
      pt->ks_milli = (int)floor(1000.0 * pow(10.0, pt->db / 10.0) + 0.5);
      run_point(h, m_log2, pt, max_frames);
      printf("M %3d  Ks %+5.2f dB (%.3f)  frames %4d  fixed FER %.4f (%3d, it %.2f)  float FER "
             "%.4f (%3d, it %.2f)  fixed only %d  float only %d  overflow %d (%.1e)  %.0f s\n",
             1 << m_log2, pt->db, pt->ks_milli / 1000.0, pt->frames,
             (double)pt->fixed_errors / pt->frames, pt->fixed_errors, pt->fixed_iterations,
             (double)pt->float_errors / pt->frames, pt->float_errors, pt->float_iterations,
             pt->fixed_only, pt->float_only, pt->overflowed,
             overflow_per_codeword(m_log2, pt->ks_milli / 1000.0, KB_MILLI / 1000.0),
             seconds() - start);
      fflush(stdout);
      n++;
      if ((double)pt->fixed_errors / pt->frames >= BRACKET_FER &&
          (double)pt->float_errors / pt->frames >= BRACKET_FER) {
        break;
      }
    }
    for (i = 0; i < n; i++) sorted[i] = pts[n - 1 - i];
    for (i = 0; i < 3; i++) {
      fixed_db[i] = crossing(sorted, n, 0, i == 0 ? 0 : (i == 1 ? -1 : 1));
      float_db[i] = crossing(sorted, n, 1, i == 0 ? 0 : (i == 1 ? -1 : 1));
    }
    printf("M %3d  Ks at FER 1e-2: fixed %+.2f dB (95%% %+.2f .. %+.2f), float %+.2f dB "
           "(95%% %+.2f .. %+.2f), gap %+.2f dB against the %.1f dB target\n",
           1 << m_log2, fixed_db[0], fixed_db[1], fixed_db[2], float_db[0], float_db[1],
           float_db[2], fixed_db[0] - float_db[0], TARGET_GAP_DB);
    checks++;
    if (isnan(fixed_db[0]) || isnan(float_db[0]) || fixed_db[0] - float_db[0] > TARGET_GAP_DB) {
      failures++;
      printf("FAIL M %d gap not measured or above target\n", 1 << m_log2);
    }
    apz_m_free(h);
  }
  printf("%d passed, %d failed\n", checks - failures, failures);
  return failures != 0;
}
