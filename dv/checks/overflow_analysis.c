#include <math.h>
#include <stdio.h>

#define KS 2.0
#define TARGET 1e-3
#define NZ_DEFAULT 4
#define N_KB 10

static const double kb_list[N_KB] = {1e-4, 2e-4, 5e-4, 1e-3, 2e-3, 5e-3, 0.01, 0.02, 0.05, 0.1};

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

/* more than nz_max nonzero observed slots in a symbol, the pulse slot included */
static double symbol_overflow(int m_log2, int nz_max, double ks, double kb) {
  int others = (1 << m_log2) - 1;
  double q_empty = -expm1(-kb);
  double q_pulse = -expm1(-(ks + kb));
  double p = 0.0;
  int k;
  for (k = 0; k <= others; k++) {
    double pmf = binomial_pmf(others, k, q_empty);
    if (k + 1 > nz_max) p += q_pulse * pmf;
    if (k > nz_max) p += (1.0 - q_pulse) * pmf;
  }
  return p;
}

static double codeword_overflow(int m_log2, int nz_max, double ks, double kb) {
  int symbols = 15120 / m_log2;
  return -expm1(symbols * log1p(-symbol_overflow(m_log2, nz_max, ks, kb)));
}

/* background at which the codeword overflow probability reaches the target, by bisection in log */
static double background_limit(int m_log2, int nz_max) {
  double lo = log(1e-6);
  double hi = log(1.0);
  int it;
  for (it = 0; it < 80; it++) {
    double mid = 0.5 * (lo + hi);
    if (codeword_overflow(m_log2, nz_max, KS, exp(mid)) < TARGET) {
      lo = mid;
    } else {
      hi = mid;
    }
  }
  return exp(0.5 * (lo + hi));
}

/* a direct check of the binomial sum: M = 16, NZ_MAX = 2, pulse always nonzero, 3 of 15 */
static double enumerate_m16_nz2(double kb) {
  double q = -expm1(-kb);
  double none_or_one = pow(1.0 - q, 15) + 15.0 * q * pow(1.0 - q, 14);
  return 1.0 - none_or_one;
}

int main(void) {
  int m_log2;
  int nz;
  int k;

  printf("overflow probability per codeword at Ks = %.1f\n", KS);
  for (m_log2 = 4; m_log2 <= 7; m_log2++) {
    printf("\nM = %d, %d symbols\nKb      ", 1 << m_log2, 15120 / m_log2);
    for (nz = 2; nz <= 8; nz++) printf("  NZ_MAX=%d", nz);
    printf("\n");
    for (k = 0; k < N_KB; k++) {
      printf("%-7g", kb_list[k]);
      for (nz = 2; nz <= 8; nz++) printf(" %9.2e", codeword_overflow(m_log2, nz, KS, kb_list[k]));
      printf("\n");
    }
    printf("background for 1e-3 a codeword:");
    for (nz = 2; nz <= 8; nz++) printf(" %.2e", background_limit(m_log2, nz));
    printf("\n");
  }

  printf("\nNZ_MAX = %d keeps overflow below %.0e a codeword up to Kb =", NZ_DEFAULT, TARGET);
  for (m_log2 = 4; m_log2 <= 7; m_log2++) {
    printf(" %.2e (M = %d)", background_limit(m_log2, NZ_DEFAULT), 1 << m_log2);
  }
  printf("\n");

  /* self-consistency of the sums */
  for (k = 0; k < N_KB; k++) {
    double direct = enumerate_m16_nz2(kb_list[k]);
    double sum = symbol_overflow(4, 2, 1e3, kb_list[k]);
    check(fabs(direct - sum) <= 1e-9 * direct + 1e-300, "symbol overflow sum against direct form");
  }
  for (m_log2 = 4; m_log2 <= 7; m_log2++) {
    for (nz = 2; nz < 8; nz++) {
      check(background_limit(m_log2, nz) < background_limit(m_log2, nz + 1),
            "background limit grows with NZ_MAX");
    }
    check(fabs(codeword_overflow(m_log2, NZ_DEFAULT, KS, background_limit(m_log2, NZ_DEFAULT)) -
               TARGET) < 1e-6,
          "background limit meets the target");
  }
  printf("%d passed, %d failed\n", passed, failed);
  return failed != 0 || passed == 0;
}
