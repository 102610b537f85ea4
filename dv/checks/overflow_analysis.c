#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "apz_model.h"

#define KS 2.0
#define TARGET 1e-3
#define NZ_DEFAULT 4
#define N_KB 10
#define MAX_APERTURES 4
#define LANES 16
#define COUNT_MAX 15
#define APERTURE_SEED_STEP 0x10000000
#define N_RUNS 3

static const double kb_list[N_KB] = {1e-4, 2e-4, 5e-4, 1e-3, 2e-3, 5e-3, 0.01, 0.02, 0.05, 0.1};

/* the one-aperture limit at M = 16 as the results give it, rounded */
#define KB_M16_ROUNDED 3.9e-3

/* signal of aperture a relative to aperture 0, at equal background */
static const double relative_signal[MAX_APERTURES] = {1.0, 0.8, 0.6, 0.4};

/* monte carlo points: order, apertures, background in thousandths, codewords */
static const int runs[N_RUNS][4] = {{4, 4, 4, 1000}, {6, 3, 1, 300}, {7, 2, 2, 300}};

static int passed;
static int failed;

static void check(int ok, const char *what) {
  if (ok) {
    passed++;
  } else {
    failed++;
    printf("FAIL %s\n", what);
  }
}

static double binomial_pmf(int n, int k, double p) {
  return exp(lgamma(n + 1.0) - lgamma(k + 1.0) - lgamma(n - k + 1.0) + k * log(p) +
             (n - k) * log1p(-p));
}

static double summed_signal(double ks, int apertures) {
  double sum = 0.0;
  int a;
  for (a = 0; a < apertures; a++) sum += ks * relative_signal[a];
  return sum;
}

/*
 * More than nz_max slots of a symbol fired, the pulse slot included. A slot fired when it fired
 * in any aperture. The pulse lies in the same slot of every aperture, so it sees the summed
 * signal and the summed background, and every other slot the summed background.
 */
static double symbol_overflow(int m_log2, int nz_max, double ks, double kb, int apertures) {
  int others = (1 << m_log2) - 1;
  double q_empty = -expm1(-apertures * kb);
  double q_pulse = -expm1(-(summed_signal(ks, apertures) + apertures * kb));
  double p = 0.0;
  int k;
  for (k = 0; k <= others; k++) {
    double pmf = binomial_pmf(others, k, q_empty);
    if (k + 1 > nz_max) p += q_pulse * pmf;
    if (k > nz_max) p += (1.0 - q_pulse) * pmf;
  }
  return p;
}

static double codeword_overflow(int m_log2, int nz_max, double ks, double kb, int apertures) {
  int symbols = 15120 / m_log2;
  return -expm1(symbols * log1p(-symbol_overflow(m_log2, nz_max, ks, kb, apertures)));
}

/* background at which the codeword overflow probability reaches the target, by bisection in log */
static double background_limit(int m_log2, int nz_max, double ks, int apertures) {
  double lo = log(1e-6);
  double hi = log(1.0);
  int it;
  for (it = 0; it < 80; it++) {
    double mid = 0.5 * (lo + hi);
    if (codeword_overflow(m_log2, nz_max, ks, exp(mid), apertures) < TARGET) {
      lo = mid;
    } else {
      hi = mid;
    }
  }
  return exp(0.5 * (lo + hi));
}

/*
 * A direct check of the binomial sum: M = 16, NZ_MAX = 2, pulse always nonzero, 3 of 15, with
 * a slot empty only when it is empty in every aperture
 */
static double enumerate_m16_nz2(double kb, int apertures) {
  double q = 1.0 - pow(exp(-kb), apertures);
  double none_or_one = pow(1.0 - q, 15) + 15.0 * q * pow(1.0 - q, 14);
  return 1.0 - none_or_one;
}

/*
 * Codewords from the model's encoder, one channel draw of each for every aperture, counts summed
 * slot by slot, and the overflow flags of the model's partial statistics
 */
static void overflow_run(int m_log2, int apertures, int kb_milli, int codewords) {
  int h = apz_m_new(m_log2, 0, NZ_DEFAULT, 7, 8, 8, 32);
  int beats;
  int symbols;
  unsigned char *counts;
  long symbols_over = 0;
  long codewords_over = 0;
  double kb = kb_milli / 1000.0;
  double p_symbol;
  double p_codeword;
  double n;
  int ks_milli[MAX_APERTURES];
  int cw;
  int a;
  int i;

  if (h < 0) {
    check(0, "model context");
    return;
  }
  beats = apz_m_frame_beats(h);
  symbols = apz_m_symbols(h);
  counts = malloc((size_t)beats * LANES);
  if (counts == NULL) {
    check(0, "frame buffer");
    apz_m_free(h);
    return;
  }
  for (a = 0; a < apertures; a++) ks_milli[a] = (int)lround(1000.0 * KS * relative_signal[a]);

  for (cw = 0; cw < codewords; cw++) {
    int over;
    apz_m_data_random(h, cw + 1);
    apz_m_encode(h);
    memset(counts, 0, (size_t)beats * LANES);
    for (a = 0; a < apertures; a++) {
      apz_m_channel(h, cw * 7 + 3 + a * APERTURE_SEED_STEP, ks_milli[a], kb_milli, 0, 0);
      for (i = 0; i < beats * LANES; i++) {
        int sum = counts[i] + apz_m_rx_count(h, i / LANES, i % LANES);
        counts[i] = (unsigned char)(sum < COUNT_MAX ? sum : COUNT_MAX);
      }
    }
    for (i = 0; i < beats * LANES; i++) apz_m_set_rx(h, i / LANES, i % LANES, counts[i], 0);
    apz_m_compress(h);
    over = apz_m_cs_ovf_count(h);
    symbols_over += over;
    codewords_over += over > 0;
  }

  p_symbol = symbol_overflow(m_log2, NZ_DEFAULT, KS, kb, apertures);
  p_codeword = codeword_overflow(m_log2, NZ_DEFAULT, KS, kb, apertures);
  n = (double)codewords * symbols;
  printf("M = %d monte carlo, %d apertures at Kb = %g, NZ_MAX = %d, %d codewords: symbols "
         "overflowed %ld (exact %.1f), codewords %.4f (exact %.4f)\n",
         1 << m_log2, apertures, kb, NZ_DEFAULT, codewords, symbols_over, n * p_symbol,
         (double)codewords_over / codewords, p_codeword);
  check(fabs(symbols_over - n * p_symbol) < 4.0 * sqrt(n * p_symbol * (1.0 - p_symbol)) + 1.0,
        "monte carlo overflowed symbols agree with the exact figure");
  check(fabs((double)codewords_over / codewords - p_codeword) <
            4.0 * sqrt(p_codeword * (1.0 - p_codeword) / codewords) + 1.0 / codewords,
        "monte carlo overflowed codewords agree with the exact figure");
  free(counts);
  apz_m_free(h);
}

int main(void) {
  int m_log2;
  int nz;
  int k;
  int apertures;

  printf("overflow probability per codeword at Ks = %.1f\n", KS);
  for (m_log2 = 4; m_log2 <= 7; m_log2++) {
    printf("\nM = %d, %d symbols\nKb      ", 1 << m_log2, 15120 / m_log2);
    for (nz = 2; nz <= 8; nz++) printf("  NZ_MAX=%d", nz);
    printf("\n");
    for (k = 0; k < N_KB; k++) {
      printf("%-7g", kb_list[k]);
      for (nz = 2; nz <= 8; nz++) {
        printf(" %9.2e", codeword_overflow(m_log2, nz, KS, kb_list[k], 1));
      }
      printf("\n");
    }
    printf("background for 1e-3 a codeword:");
    for (nz = 2; nz <= 8; nz++) printf(" %.2e", background_limit(m_log2, nz, KS, 1));
    printf("\n");
  }

  printf("\nNZ_MAX = %d keeps overflow below %.0e a codeword up to Kb =", NZ_DEFAULT, TARGET);
  for (m_log2 = 4; m_log2 <= 7; m_log2++) {
    printf(" %.2e (M = %d)", background_limit(m_log2, NZ_DEFAULT, KS, 1), 1 << m_log2);
  }
  printf("\n");

  printf("\nbackground an aperture for 1e-3 a codeword, one to four apertures at equal background, "
         "Ks = %.1f in aperture 0 and %.1f, %.1f, %.1f in apertures 1 to 3\n",
         KS, KS * relative_signal[1], KS * relative_signal[2], KS * relative_signal[3]);
  for (m_log2 = 4; m_log2 <= 7; m_log2++) {
    printf("\nM = %d\napertures", 1 << m_log2);
    for (nz = 2; nz <= 8; nz++) printf("  NZ_MAX=%d", nz);
    printf("\n");
    for (apertures = 1; apertures <= MAX_APERTURES; apertures++) {
      printf("%-9d", apertures);
      for (nz = 2; nz <= 8; nz++) {
        printf("  %8.2e", background_limit(m_log2, nz, KS, apertures));
      }
      printf("\n");
    }
  }

  {
    static const char *const models[3] = {"relative signals", "Ks = 2.0 summed over the apertures",
                                          "a bright pulse"};
    int model;
    for (model = 0; model < 3; model++) {
      printf("\nNZ_MAX = %d, background an aperture for 1e-3 a codeword, %s\napertures", NZ_DEFAULT,
             models[model]);
      for (m_log2 = 4; m_log2 <= 7; m_log2++) printf("  M = %-5d", 1 << m_log2);
      printf("\n");
      for (apertures = 1; apertures <= MAX_APERTURES; apertures++) {
        double ks = model == 0 ? KS : model == 1 ? KS / summed_signal(1.0, apertures) : 1e3;
        printf("%-9d", apertures);
        for (m_log2 = 4; m_log2 <= 7; m_log2++) {
          printf("  %8.2e", background_limit(m_log2, NZ_DEFAULT, ks, apertures));
        }
        printf("\n");
      }
    }
  }

  printf("\nNZ_MAX = %d, overflow a codeword at the one-aperture limit of each order\n",
         NZ_DEFAULT);
  for (m_log2 = 4; m_log2 <= 7; m_log2++) {
    double kb = background_limit(m_log2, NZ_DEFAULT, KS, 1);
    printf("M = %d, Kb = %.2e an aperture:", 1 << m_log2, kb);
    for (apertures = 1; apertures <= MAX_APERTURES; apertures++) {
      printf(" %.3e (%d)", codeword_overflow(m_log2, NZ_DEFAULT, KS, kb, apertures), apertures);
    }
    printf("\n");
  }
  printf("M = 16, Kb = %.1e an aperture, four apertures: %.3f a codeword (%.3f at Ks = %.1f "
         "summed, %.3f with a bright pulse)\n",
         KB_M16_ROUNDED, codeword_overflow(4, NZ_DEFAULT, KS, KB_M16_ROUNDED, 4),
         codeword_overflow(4, NZ_DEFAULT, KS / summed_signal(1.0, 4), KB_M16_ROUNDED, 4), KS,
         codeword_overflow(4, NZ_DEFAULT, 1e3, KB_M16_ROUNDED, 4));
  printf("\n");

  for (k = 0; k < N_RUNS; k++) overflow_run(runs[k][0], runs[k][1], runs[k][2], runs[k][3]);

  /* self-consistency of the sums */
  for (apertures = 1; apertures <= MAX_APERTURES; apertures++) {
    for (k = 0; k < N_KB; k++) {
      double direct = enumerate_m16_nz2(kb_list[k], apertures);
      double sum = symbol_overflow(4, 2, 1e3, kb_list[k], apertures);
      check(fabs(direct - sum) <= 1e-9 * direct + 1e-300,
            "symbol overflow sum against direct form");
    }
  }
  for (m_log2 = 4; m_log2 <= 7; m_log2++) {
    for (apertures = 1; apertures <= MAX_APERTURES; apertures++) {
      double limit = background_limit(m_log2, NZ_DEFAULT, KS, apertures);
      for (nz = 2; nz < 8; nz++) {
        check(background_limit(m_log2, nz, KS, apertures) <
                  background_limit(m_log2, nz + 1, KS, apertures),
              "background limit grows with NZ_MAX");
        if (apertures > 1) {
          check(background_limit(m_log2, nz, KS, apertures) <
                    background_limit(m_log2, nz, KS, apertures - 1),
                "background limit falls with more apertures");
        }
      }
      check(fabs(codeword_overflow(m_log2, NZ_DEFAULT, KS, limit, apertures) - TARGET) < 1e-6,
            "background limit meets the target");
    }
  }
  printf("%d passed, %d failed\n", passed, failed);
  return failed != 0 || passed == 0;
}
