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
#define ENOUGH_ERRORS 100
#define MAX_POINTS 64
#define MAX_CHUNKS 1024
#define KS_MILLI_LIMIT 2048
#define FRAME_LIMIT (1 << 17)

struct point {
  int m;
  int ks_milli;
  long frames;
  long fixed_errors;
  long float_errors;
  long fixed_only;
  long float_only;
  long overflowed;
  long fixed_iterations;
  long float_iterations;
  double fixed_seconds;
  double float_seconds;
  int chunks;
  long first[MAX_CHUNKS];
  long count[MAX_CHUNKS];
};

static double seconds(void) {
  return (double)clock() / CLOCKS_PER_SEC;
}

static double point_db(const struct point *pt) {
  return 10.0 * log10(pt->ks_milli / 1000.0);
}

static int m_log2_of(int m) {
  switch (m) {
    case 16: return 4;
    case 32: return 5;
    case 64: return 6;
    case 128: return 7;
    default: return 0;
  }
}

static double binomial_tail_ge(long n, long k, double p) {
  double sum = 0.0;
  long i;
  if (k <= 0) return 1.0;
  for (i = k; i <= n; i++) {
    double term = exp(lgamma(n + 1.0) - lgamma(i + 1.0) - lgamma(n - i + 1.0) + i * log(p) +
                      (n - i) * log1p(-p));
    sum += term;
    if (i > n * p && term < 1e-18 * sum) break;
  }
  return sum;
}

/* clopper-pearson 95% interval by bisection */
static double cp_bound(long n, long k, int upper) {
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

/*
 * Frame i of a point draws its data from seed 1 + i and its channel from a
 * seed that packs order, level and frame, so no two frames of a run share a
 * channel draw. Both decoders decode the same draw.
 */
static int run_chunk(int m, const char *db_text, long frames, long index) {
  int m_log2 = m_log2_of(m);
  double db = atof(db_text);
  int ks_milli = (int)floor(1000.0 * pow(10.0, db / 10.0) + 0.5);
  long first = index * frames;
  struct point pt;
  int h;
  int scale;
  int erase;
  long i;

  if (m_log2 == 0 || ks_milli <= 0 || ks_milli >= KS_MILLI_LIMIT || frames <= 0 || index < 0 ||
      first + frames > FRAME_LIMIT) {
    fprintf(stderr, "fer_compare: chunk M %d, %s dB, %ld frames, index %ld out of range\n", m,
            db_text, frames, index);
    return 2;
  }
  memset(&pt, 0, sizeof pt);
  h = apz_m_new(m_log2, 0, NZ_MAX, LLR_W, SM_W, N_OUTER, WIN_LEN);
  scale = apz_m_nominal_scale(ks_milli, KB_MILLI);
  erase = apz_m_nominal_erase(ks_milli);

  for (i = first; i < first + frames; i++) {
    int seed = (m_log2 << 28) | (ks_milli << 17) | (int)i;
    int iterations;
    int overflow;
    int fixed_bad;
    int float_bad;
    double t0;
    double t1;
    double t2;

    apz_m_data_random(h, 1 + (int)i);
    apz_m_encode(h);
    apz_m_channel(h, seed, ks_milli, KB_MILLI, 0, 0);

    t0 = seconds();
    apz_m_dec_init(h, scale, erase);
    iterations = apz_m_decode(h, ITER_LIMIT, 1);
    overflow = apz_m_cs_ovf_count(h) != 0;
    fixed_bad = apz_m_dec_bit_errors(h, 2 * iterations) != 0 || overflow;
    t1 = seconds();
    pt.float_iterations += apz_m_decode_float(h, ks_milli, KB_MILLI, ITER_LIMIT, 1);
    float_bad = apz_m_float_bit_errors(h) != 0;
    t2 = seconds();

    pt.fixed_seconds += t1 - t0;
    pt.float_seconds += t2 - t1;
    pt.fixed_iterations += iterations;
    pt.frames++;
    pt.overflowed += overflow;
    pt.fixed_errors += fixed_bad;
    pt.float_errors += float_bad;
    pt.fixed_only += fixed_bad && !float_bad;
    pt.float_only += float_bad && !fixed_bad;
  }
  apz_m_free(h);

  printf("M %d ks_milli %d first %ld frames %ld fixed_errors %ld float_errors %ld fixed_only %ld "
         "float_only %ld overflow %ld fixed_iterations %ld float_iterations %ld fixed_seconds "
         "%.2f float_seconds %.2f\n",
         m, ks_milli, first, pt.frames, pt.fixed_errors, pt.float_errors, pt.fixed_only,
         pt.float_only, pt.overflowed, pt.fixed_iterations, pt.float_iterations, pt.fixed_seconds,
         pt.float_seconds);
  return 0;
}

/* level where the error rate crosses the target, log-linear between neighbouring levels */
static double crossing(struct point *const *pts, int n, int which, int bound) {
  int i;
  for (i = 0; i + 1 < n; i++) {
    const struct point *a = pts[i];
    const struct point *b = pts[i + 1];
    long ea = which ? a->float_errors : a->fixed_errors;
    long eb = which ? b->float_errors : b->fixed_errors;
    double fa = bound ? cp_bound(a->frames, ea, bound > 0) : (double)ea / a->frames;
    double fb = bound ? cp_bound(b->frames, eb, bound > 0) : (double)eb / b->frames;
    if (fa <= 0.0) fa = 0.5 / a->frames;
    if (fb <= 0.0) fb = 0.5 / b->frames;
    if (fa <= TARGET_FER && fb > TARGET_FER) {
      return point_db(b) + (point_db(a) - point_db(b)) * (log10(fb) - log10(TARGET_FER)) /
                               (log10(fb) - log10(fa));
    }
  }
  return NAN;
}

static int read_chunks(const char *path, struct point *points, int *n_points) {
  FILE *file = fopen(path, "r");
  char line[512];
  int lines = 0;
  if (file == NULL) {
    fprintf(stderr, "fer_compare: cannot read %s\n", path);
    return 1;
  }
  while (fgets(line, sizeof line, file) != NULL) {
    struct point c;
    struct point *pt = NULL;
    long first;
    int fields;
    int i;
    memset(&c, 0, sizeof c);
    fields = sscanf(line,
                    "M %d ks_milli %d first %ld frames %ld fixed_errors %ld float_errors %ld "
                    "fixed_only %ld float_only %ld overflow %ld fixed_iterations %ld "
                    "float_iterations %ld fixed_seconds %lf float_seconds %lf",
                    &c.m, &c.ks_milli, &first, &c.frames, &c.fixed_errors,
                    &c.float_errors, &c.fixed_only, &c.float_only, &c.overflowed,
                    &c.fixed_iterations, &c.float_iterations, &c.fixed_seconds,
                    &c.float_seconds);
    if (fields != 13 || m_log2_of(c.m) == 0 || c.frames <= 0 || first < 0) {
      fprintf(stderr, "fer_compare: %s: unparsed line: %s", path, line);
      fclose(file);
      return 1;
    }
    lines++;

    for (i = 0; i < *n_points; i++) {
      if (points[i].m == c.m && points[i].ks_milli == c.ks_milli) pt = &points[i];
    }
    if (pt == NULL) {
      if (*n_points == MAX_POINTS) {
        fprintf(stderr, "fer_compare: more than %d points\n", MAX_POINTS);
        fclose(file);
        return 1;
      }
      pt = &points[(*n_points)++];
      memset(pt, 0, sizeof *pt);
      pt->m = c.m;
      pt->ks_milli = c.ks_milli;
    }
    if (pt->chunks == MAX_CHUNKS) {
      fprintf(stderr, "fer_compare: too many chunks at M %d, ks_milli %d\n", c.m, c.ks_milli);
      fclose(file);
      return 1;
    }

    /* chunks of one point must cover disjoint frames */
    for (i = 0; i < pt->chunks; i++) {
      if (first < pt->first[i] + pt->count[i] && pt->first[i] < first + c.frames) {
        fprintf(stderr, "fer_compare: %s: frames %ld to %ld at M %d, ks_milli %d counted twice\n",
                path, first, first + c.frames - 1, c.m, c.ks_milli);
        fclose(file);
        return 1;
      }
    }
    pt->first[pt->chunks] = first;
    pt->count[pt->chunks] = c.frames;
    pt->chunks++;
    pt->frames += c.frames;
    pt->fixed_errors += c.fixed_errors;
    pt->float_errors += c.float_errors;
    pt->fixed_only += c.fixed_only;
    pt->float_only += c.float_only;
    pt->overflowed += c.overflowed;
    pt->fixed_iterations += c.fixed_iterations;
    pt->float_iterations += c.float_iterations;
    pt->fixed_seconds += c.fixed_seconds;
    pt->float_seconds += c.float_seconds;
  }
  fclose(file);
  if (lines == 0) {
    fprintf(stderr, "fer_compare: %s holds no chunk\n", path);
    return 1;
  }
  return 0;
}

static void print_range(const char *name, double value, double low, double high) {
  printf("  %s %+.3f dB (", name, value);
  if (isnan(low)) {
    printf("not resolved");
  } else {
    printf("%+.3f", low);
  }
  printf(" .. ");
  if (isnan(high)) {
    printf("not resolved");
  } else {
    printf("%+.3f", high);
  }
  printf(")\n");
}

static int combine(int count, char **paths) {
  static const int orders[4] = {16, 32, 64, 128};
  static struct point points[MAX_POINTS];
  int n_points = 0;
  int checks = 0;
  int failures = 0;
  int o;
  int i;

  for (i = 0; i < count; i++) {
    if (read_chunks(paths[i], points, &n_points) != 0) return 2;
  }
  printf("fixed point against floating point, rate 1/2, Kb = %.3f, iteration limit %d with CRC "
         "stop, NZ_MAX %d, LLR_W %d, SM_W %d, N_OUTER %d\n",
         KB_MILLI / 1000.0, ITER_LIMIT, NZ_MAX, LLR_W, SM_W, N_OUTER);

  for (o = 0; o < 4; o++) {
    struct point *sorted[MAX_POINTS];
    int n = 0;
    int j;
    double fixed_db[3];
    double float_db[3];
    double gap_low;
    double gap_high;

    /* levels of this order, highest first */
    for (i = 0; i < n_points; i++) {
      if (points[i].m != orders[o]) continue;
      for (j = n; j > 0 && sorted[j - 1]->ks_milli < points[i].ks_milli; j--) {
        sorted[j] = sorted[j - 1];
      }
      sorted[j] = &points[i];
      n++;
    }
    if (n == 0) continue;

    for (i = 0; i < n; i++) {
      const struct point *pt = sorted[i];
      printf("M %3d  Ks %+6.3f dB (%.3f)  frames %6ld  fixed FER %.5f (%4ld, 95%% %.5f .. %.5f, "
             "it %.2f, %.3f s)  float FER %.5f (%4ld, 95%% %.5f .. %.5f, it %.2f, %.3f s)  "
             "fixed only %ld  float only %ld  overflow %ld (%.1e)\n",
             pt->m, point_db(pt), pt->ks_milli / 1000.0, pt->frames,
             (double)pt->fixed_errors / pt->frames, pt->fixed_errors,
             cp_bound(pt->frames, pt->fixed_errors, 0), cp_bound(pt->frames, pt->fixed_errors, 1),
             (double)pt->fixed_iterations / pt->frames, pt->fixed_seconds / pt->frames,
             (double)pt->float_errors / pt->frames, pt->float_errors,
             cp_bound(pt->frames, pt->float_errors, 0), cp_bound(pt->frames, pt->float_errors, 1),
             (double)pt->float_iterations / pt->frames, pt->float_seconds / pt->frames,
             pt->fixed_only, pt->float_only, pt->overflowed,
             overflow_per_codeword(m_log2_of(pt->m), pt->ks_milli / 1000.0, KB_MILLI / 1000.0));
      if (pt->fixed_errors < ENOUGH_ERRORS || pt->float_errors < ENOUGH_ERRORS) {
        printf("M %3d  Ks %+6.3f dB has fewer than %d errors for a decoder\n", pt->m,
               point_db(pt), ENOUGH_ERRORS);
      }
    }

    for (i = 0; i < 3; i++) {
      int bound = i == 0 ? 0 : (i == 1 ? -1 : 1);
      fixed_db[i] = crossing(sorted, n, 0, bound);
      float_db[i] = crossing(sorted, n, 1, bound);
    }
    gap_low = fixed_db[1] - float_db[2];
    gap_high = fixed_db[2] - float_db[1];
    printf("M %3d  Ks at FER 1e-2:\n", orders[o]);
    print_range("fixed", fixed_db[0], fixed_db[1], fixed_db[2]);
    print_range("float", float_db[0], float_db[1], float_db[2]);
    print_range("gap  ", fixed_db[0] - float_db[0], gap_low, gap_high);

    /* the target holds only if the whole range of the gap is inside it */
    checks++;
    if (isnan(fixed_db[0]) || isnan(float_db[0]) || isnan(gap_high)) {
      failures++;
      printf("FAIL M %d gap not resolved\n", orders[o]);
    } else if (gap_high > TARGET_GAP_DB) {
      failures++;
      printf("FAIL M %d gap range reaches %+.3f dB against the %.1f dB target\n", orders[o],
             gap_high, TARGET_GAP_DB);
    } else {
      printf("PASS M %d gap within %.1f dB\n", orders[o], TARGET_GAP_DB);
    }
  }
  if (checks == 0) {
    printf("FAIL no point read\n");
    return 1;
  }
  printf("%d passed, %d failed\n", checks - failures, failures);
  return failures != 0;
}

int main(int argc, char **argv) {
  if (argc == 6 && strcmp(argv[1], "chunk") == 0) {
    return run_chunk(atoi(argv[2]), argv[3], atol(argv[4]), atol(argv[5]));
  }
  if (argc >= 3 && strcmp(argv[1], "combine") == 0) {
    return combine(argc - 2, argv + 2);
  }
  fprintf(stderr,
          "usage: fer_compare chunk M LEVEL_DB FRAMES INDEX\n"
          "       fer_compare combine CHUNK_FILE...\n");
  return 2;
}
