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
#define APERTURES 4
#define DEAD_SLOTS 16

/*
 * Modes: the release comparison of one aperture at Kb = 0.001, and aperture 0
 * alone or four apertures at relative signals 1.0, 0.8, 0.6 and 0.4 and an
 * equal background below the four-aperture overflow limit, without and with
 * dead time. A level is aperture 0's Ks in every mode.
 */
enum mode { MODE_RELEASE, MODE_ALONE, MODE_FOUR, MODE_ALONE_DEAD, MODE_FOUR_DEAD, MODES };

static const char *const mode_names[MODES] = {"release", "alone", "four", "alone-dead",
                                              "four-dead"};
static const int relative_milli[APERTURES] = {1000, 800, 600, 400};

struct point {
  int mode;
  int m;
  int ks_micro;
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
  return 10.0 * log10(pt->ks_micro / 1e6);
}

static int apertures_of(int mode) {
  return mode == MODE_FOUR || mode == MODE_FOUR_DEAD ? APERTURES : 1;
}

static int dead_of(int mode) {
  return mode == MODE_ALONE_DEAD || mode == MODE_FOUR_DEAD ? DEAD_SLOTS : 0;
}

static int mode_of(const char *name) {
  int mode;
  for (mode = 0; mode < MODES; mode++) {
    if (strcmp(name, mode_names[mode]) == 0) return mode;
  }
  return -1;
}

/* background per aperture in millionths, below the four-aperture limit at NZ_MAX 4 */
static int kb_micro_of(int mode, int m) {
  if (mode == MODE_RELEASE) return 1000 * KB_MILLI;
  return m == 16 ? 400 : m == 32 ? 200 : 100;
}

/* the specification's rule for E_a, round(8 Ks), limited to 4095 */
static int nominal_erase_micro(int ks_micro) {
  double erase = floor(8.0 * ks_micro / 1e6 + 0.5);
  return erase > 4095 ? 4095 : (int)erase;
}

static int ks_micro_of(int ks0_micro, int a) {
  return (int)floor((double)ks0_micro * relative_milli[a] / 1000.0 + 0.5);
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

/*
 * An overflowed symbol has more than NZ_MAX fired slots, the pulse slot
 * included. With several apertures ks is the summed signal and kb the summed
 * background. Dead time is left out.
 */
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
 * seed that packs order, level and frame (and dead time outside the release
 * mode), so no two frames of a mode share a channel draw. Aperture 0 alone
 * and four apertures share aperture 0's draw at a level. Both decoders decode
 * the same draw.
 */
static int run_chunk(int mode, int m, const char *db_text, long frames, long index) {
  int m_log2 = m_log2_of(m);
  double db = atof(db_text);
  double ks_linear = pow(10.0, db / 10.0);
  int ks_milli = (int)floor(1000.0 * ks_linear + 0.5);
  int ks_micro = mode == MODE_RELEASE ? 1000 * ks_milli : (int)floor(1e6 * ks_linear + 0.5);
  int kb_micro = kb_micro_of(mode, m);
  int apertures = apertures_of(mode);
  int dead = dead_of(mode);
  long first = index * frames;
  struct point pt;
  int h;
  int a;
  long i;

  if (m_log2 == 0 || ks_milli <= 0 || ks_milli >= KS_MILLI_LIMIT || frames <= 0 || index < 0 ||
      first + frames > FRAME_LIMIT) {
    fprintf(stderr, "fer_compare: chunk %s M %d, %s dB, %ld frames, index %ld out of range\n",
            mode_names[mode], m, db_text, frames, index);
    return 2;
  }
  memset(&pt, 0, sizeof pt);
  h = apz_m_new(m_log2, 0, NZ_MAX, LLR_W, SM_W, N_OUTER, WIN_LEN);
  apz_m_ap_enable(h, (1 << apertures) - 1);
  for (a = 0; a < apertures; a++) {
    int ks_a = ks_micro_of(ks_micro, a);
    if (mode == MODE_RELEASE) {
      apz_m_set_job_ap(h, a, apz_m_nominal_scale(ks_milli, KB_MILLI),
                       apz_m_nominal_erase(ks_milli));
    } else {
      apz_m_set_job_ap(h, a, apz_m_nominal_scale(ks_a, kb_micro), nominal_erase_micro(ks_a));
    }
  }

  for (i = first; i < first + frames; i++) {
    int seed = mode == MODE_RELEASE
                   ? (m_log2 << 28) | (ks_milli << 17) | (int)i
                   : (int)(((unsigned)(m_log2 - 4) << 30) | ((unsigned)(dead != 0) << 29) |
                           ((unsigned)ks_milli << 17) | (unsigned)i);
    int iterations;
    int overflow;
    int fixed_bad;
    int float_bad;
    double t0;
    double t1;
    double t2;

    apz_m_data_random(h, 1 + (int)i);
    apz_m_encode(h);
    if (mode == MODE_RELEASE) {
      apz_m_channel(h, seed, ks_milli, KB_MILLI, 0, 0);
    } else {
      for (a = 0; a < apertures; a++) {
        apz_m_channel_ap_micro(h, a, seed, ks_micro_of(ks_micro, a), kb_micro, 0, 0, dead);
      }
    }

    t0 = seconds();
    apz_m_dec_init_ap(h);
    iterations = apz_m_decode(h, ITER_LIMIT, 1);
    overflow = apz_m_cs_ovf_count(h) != 0;
    fixed_bad = apz_m_dec_bit_errors(h, 2 * iterations) != 0 || overflow;
    t1 = seconds();
    pt.float_iterations += apz_m_decode_float_ap(h, ITER_LIMIT, 1);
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

  printf("mode %s M %d ks_micro %d first %ld frames %ld fixed_errors %ld float_errors %ld "
         "fixed_only %ld float_only %ld overflow %ld fixed_iterations %ld float_iterations %ld "
         "fixed_seconds %.2f float_seconds %.2f\n",
         mode_names[mode], m, ks_micro, first, pt.frames, pt.fixed_errors, pt.float_errors,
         pt.fixed_only, pt.float_only, pt.overflowed, pt.fixed_iterations, pt.float_iterations,
         pt.fixed_seconds, pt.float_seconds);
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
    char name[32];
    long first;
    int fields;
    int i;
    memset(&c, 0, sizeof c);
    fields = sscanf(line,
                    "mode %31s M %d ks_micro %d first %ld frames %ld fixed_errors %ld "
                    "float_errors %ld fixed_only %ld float_only %ld overflow %ld "
                    "fixed_iterations %ld float_iterations %ld fixed_seconds %lf "
                    "float_seconds %lf",
                    name, &c.m, &c.ks_micro, &first, &c.frames, &c.fixed_errors,
                    &c.float_errors, &c.fixed_only, &c.float_only, &c.overflowed,
                    &c.fixed_iterations, &c.float_iterations, &c.fixed_seconds,
                    &c.float_seconds);
    c.mode = fields >= 1 ? mode_of(name) : -1;
    if (fields != 14 || c.mode < 0 || m_log2_of(c.m) == 0 || c.frames <= 0 || first < 0) {
      fprintf(stderr, "fer_compare: %s: unparsed line: %s", path, line);
      fclose(file);
      return 1;
    }
    lines++;

    for (i = 0; i < *n_points; i++) {
      if (points[i].mode == c.mode && points[i].m == c.m && points[i].ks_micro == c.ks_micro) {
        pt = &points[i];
      }
    }
    if (pt == NULL) {
      if (*n_points == MAX_POINTS) {
        fprintf(stderr, "fer_compare: more than %d points\n", MAX_POINTS);
        fclose(file);
        return 1;
      }
      pt = &points[(*n_points)++];
      memset(pt, 0, sizeof *pt);
      pt->mode = c.mode;
      pt->m = c.m;
      pt->ks_micro = c.ks_micro;
    }
    if (pt->chunks == MAX_CHUNKS) {
      fprintf(stderr, "fer_compare: too many chunks at %s M %d, ks_micro %d\n", name, c.m,
              c.ks_micro);
      fclose(file);
      return 1;
    }

    /* chunks of one point must cover disjoint frames */
    for (i = 0; i < pt->chunks; i++) {
      if (first < pt->first[i] + pt->count[i] && pt->first[i] < first + c.frames) {
        fprintf(stderr, "fer_compare: %s: frames %ld to %ld at %s M %d, ks_micro %d counted twice\n",
                path, first, first + c.frames - 1, name, c.m, c.ks_micro);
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

/* level at FER 1e-2 of one decoder: estimate, then the ends of its 95% range */
struct level {
  double at[3];
};

static int sorted_points(struct point *points, int n_points, int mode, int m,
                         struct point **sorted) {
  int n = 0;
  int i;
  int j;
  for (i = 0; i < n_points; i++) {
    if (points[i].mode != mode || points[i].m != m) continue;
    for (j = n; j > 0 && sorted[j - 1]->ks_micro < points[i].ks_micro; j--) {
      sorted[j] = sorted[j - 1];
    }
    sorted[j] = &points[i];
    n++;
  }
  return n;
}

/* returns 1 when the point has enough errors for both decoders */
static int print_point(const struct point *pt) {
  int apertures = apertures_of(pt->mode);
  double ks = pt->ks_micro / 1e6;
  double kb = kb_micro_of(pt->mode, pt->m) / 1e6;
  double sum = 0.0;
  int a;
  for (a = 0; a < apertures; a++) sum += ks_micro_of(pt->ks_micro, a) / 1e6;
  printf("%-10s M %3d  Ks %+6.3f dB (%.4f)  frames %6ld  fixed FER %.5f (%4ld, 95%% %.5f .. "
         "%.5f, it %.2f, %.3f s)  float FER %.5f (%4ld, 95%% %.5f .. %.5f, it %.2f, %.3f s)  "
         "fixed only %ld  float only %ld  overflow %ld (%.1e)\n",
         mode_names[pt->mode], pt->m, point_db(pt), ks, pt->frames,
         (double)pt->fixed_errors / pt->frames, pt->fixed_errors,
         cp_bound(pt->frames, pt->fixed_errors, 0), cp_bound(pt->frames, pt->fixed_errors, 1),
         (double)pt->fixed_iterations / pt->frames, pt->fixed_seconds / pt->frames,
         (double)pt->float_errors / pt->frames, pt->float_errors,
         cp_bound(pt->frames, pt->float_errors, 0), cp_bound(pt->frames, pt->float_errors, 1),
         (double)pt->float_iterations / pt->frames, pt->float_seconds / pt->frames,
         pt->fixed_only, pt->float_only, pt->overflowed,
         overflow_per_codeword(m_log2_of(pt->m), sum, apertures * kb));
  if (pt->fixed_errors < ENOUGH_ERRORS || pt->float_errors < ENOUGH_ERRORS) {
    printf("%-10s M %3d  Ks %+6.3f dB has fewer than %d errors for a decoder\n",
           mode_names[pt->mode], pt->m, point_db(pt), ENOUGH_ERRORS);
    return 0;
  }
  return 1;
}

static void print_difference(const char *name, const struct level *high, const struct level *low) {
  print_range(name, high->at[0] - low->at[0], high->at[1] - low->at[2],
              high->at[2] - low->at[1]);
}

static int combine(int count, char **paths) {
  static const int orders[4] = {16, 32, 64, 128};
  static struct point points[MAX_POINTS];
  struct level fixed[MODES][4];
  struct level floating[MODES][4];
  int present[MODES][4];
  int n_points = 0;
  int checks = 0;
  int failures = 0;
  int mode;
  int o;
  int i;

  for (i = 0; i < count; i++) {
    if (read_chunks(paths[i], points, &n_points) != 0) return 2;
  }
  printf("fixed point against floating point, rate 1/2, iteration limit %d with CRC stop, "
         "NZ_MAX %d, LLR_W %d, SM_W %d, N_OUTER %d\n",
         ITER_LIMIT, NZ_MAX, LLR_W, SM_W, N_OUTER);
  printf("release: one aperture at Kb %.3f; alone, four: aperture 0 alone or four apertures at "
         "relative signals 1.0, 0.8, 0.6, 0.4, Kb per aperture %.4f (M 16), %.4f (M 32), "
         "%.4f (M 64 and 128); -dead: dead time of %d slots after every detection; a level is "
         "aperture 0's Ks\n",
         KB_MILLI / 1000.0, kb_micro_of(MODE_FOUR, 16) / 1e6, kb_micro_of(MODE_FOUR, 32) / 1e6,
         kb_micro_of(MODE_FOUR, 64) / 1e6, DEAD_SLOTS);

  for (mode = 0; mode < MODES; mode++) {
    for (o = 0; o < 4; o++) {
      struct point *sorted[MAX_POINTS];
      int n = sorted_points(points, n_points, mode, orders[o], sorted);
      double gap_low;
      double gap_high;
      int enough = 1;

      present[mode][o] = n > 0;
      if (n == 0) continue;
      for (i = 0; i < n; i++) {
        enough &= print_point(sorted[i]);
      }
      for (i = 0; i < 3; i++) {
        int bound = i == 0 ? 0 : (i == 1 ? -1 : 1);
        fixed[mode][o].at[i] = crossing(sorted, n, 0, bound);
        floating[mode][o].at[i] = crossing(sorted, n, 1, bound);
      }
      gap_low = fixed[mode][o].at[1] - floating[mode][o].at[2];
      gap_high = fixed[mode][o].at[2] - floating[mode][o].at[1];
      printf("%-10s M %3d  Ks at FER 1e-2:\n", mode_names[mode], orders[o]);
      print_range("fixed", fixed[mode][o].at[0], fixed[mode][o].at[1], fixed[mode][o].at[2]);
      print_range("float", floating[mode][o].at[0], floating[mode][o].at[1],
                  floating[mode][o].at[2]);
      print_range("gap  ", fixed[mode][o].at[0] - floating[mode][o].at[0], gap_low, gap_high);

      /* the target holds only if the whole range of the gap is inside it */
      checks++;
      if (isnan(fixed[mode][o].at[0]) || isnan(floating[mode][o].at[0]) || isnan(gap_high)) {
        failures++;
        printf("FAIL %s M %d gap not resolved\n", mode_names[mode], orders[o]);
      } else if (!enough) {
        failures++;
        printf("FAIL %s M %d a point has fewer than %d errors\n", mode_names[mode], orders[o],
               ENOUGH_ERRORS);
      } else if (gap_high > TARGET_GAP_DB) {
        failures++;
        printf("FAIL %s M %d gap range reaches %+.3f dB against the %.1f dB target\n",
               mode_names[mode], orders[o], gap_high, TARGET_GAP_DB);
      } else {
        printf("PASS %s M %d gap within %.1f dB\n", mode_names[mode], orders[o],
               TARGET_GAP_DB);
      }
    }
  }

  /* combining gain: aperture 0 alone against four apertures, at aperture 0's Ks */
  for (o = 0; o < 4; o++) {
    for (i = 0; i < 2; i++) {
      int alone = i ? MODE_ALONE_DEAD : MODE_ALONE;
      int four = i ? MODE_FOUR_DEAD : MODE_FOUR;
      if (!present[alone][o] || !present[four][o]) continue;
      printf("M %3d  combining gain of four apertures over aperture 0 alone%s:\n", orders[o],
             i ? ", with dead time" : "");
      print_difference("fixed", &fixed[alone][o], &fixed[four][o]);
      print_difference("float", &floating[alone][o], &floating[four][o]);
      print_difference("fixed four against float alone", &floating[alone][o], &fixed[four][o]);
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
    return run_chunk(MODE_RELEASE, atoi(argv[2]), argv[3], atol(argv[4]), atol(argv[5]));
  }
  if (argc == 7 && strcmp(argv[1], "chunk") == 0 && mode_of(argv[2]) >= 0) {
    return run_chunk(mode_of(argv[2]), atoi(argv[3]), argv[4], atol(argv[5]), atol(argv[6]));
  }
  if (argc >= 3 && strcmp(argv[1], "combine") == 0) {
    return combine(argc - 2, argv + 2);
  }
  fprintf(stderr,
          "usage: fer_compare chunk [MODE] M LEVEL_DB FRAMES INDEX\n"
          "       MODE is release (default), alone, four, alone-dead or four-dead\n"
          "       fer_compare combine CHUNK_FILE...\n");
  return 2;
}
