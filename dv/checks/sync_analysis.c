#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "apz_model.h"

#define MARKER_SYMS 32
#define LANES 16
#define COUNT_MAX 15
#define MIN_THR 6
#define MAX_THR 22
#define N_KB 3
#define TARGET 1e-6
#define KB_DESIGN 1
#define BRIGHT_MILLI 30000
#define MC_KB_MILLI 10
#define MAX_APERTURES 4
#define APERTURE_SEED_STEP 0x10000000
#define APERTURE_RUN_SEED 1000000

/*
 * The shorter runs of several apertures check a threshold only where 0.8 and 1.25 lie four
 * standard deviations of the count or more from the expected count. At fewer positions the
 * band fails by chance at the edge threshold of a run.
 */
#define APERTURE_MIN_POSITIONS 400.0

static const double kb_list[N_KB] = {0.0, 0.01, 0.05};
static const int spec_acq[4] = {16, 14, 12, 11};
static const int spec_lock[4] = {13, 10, 9, 8};
static const int mc_frames[4] = {3000, 2000, 1200, 800};
static const int det_frames = 2000;

/* two to four apertures, as the performance analysis states them (Marker correlation, Apertures) */
static const int aperture_acq[MAX_APERTURES - 1][4] = {
    {17, 15, 13, 12}, {17, 15, 14, 13}, {18, 16, 15, 14}};
static const int aperture_lock[MAX_APERTURES - 1][4] = {
    {13, 11, 10, 9}, {14, 12, 10, 10}, {14, 12, 11, 11}};

static const double relative_signal[MAX_APERTURES] = {1.0, 0.8, 0.6, 0.4};
static const int aperture_frames[4] = {600, 400, 240, 160};
static const int aperture_det_frames = 1000;

struct aperture_row {
  int acq;
  int lock;
  double acq_false;
  double lock_false;
  double acq_miss;
  double lock_miss;
  double lock_periods;
  double reset_acq_false;
  double reset_lock_false;
};

static struct aperture_row summary[MAX_APERTURES][4];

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

/* distribution of a sum of independent binomials plus a constant, as a pmf over 0 .. 32 */
static void binomial_add(double *pmf, int n, double p) {
  double next[MARKER_SYMS + 1];
  int i;
  int k;
  for (i = 0; i <= MARKER_SYMS; i++) next[i] = 0.0;
  for (i = 0; i <= MARKER_SYMS; i++) {
    if (pmf[i] == 0.0) continue;
    for (k = 0; k <= n && i + k <= MARKER_SYMS; k++) {
      double term = exp(lgamma(n + 1.0) - lgamma(k + 1.0) - lgamma(n - k + 1.0)) *
                    (k ? pow(p, k) : 1.0) * (n - k ? pow(1.0 - p, n - k) : 1.0);
      next[i + k] += pmf[i] * term;
    }
  }
  memcpy(pmf, next, sizeof(next));
}

static double tail(const double *pmf, int thr) {
  double sum = 0.0;
  int i;
  for (i = thr; i <= MARKER_SYMS; i++) sum += pmf[i];
  return sum;
}

static int frame_beats(int m_log2) {
  return (MARKER_SYMS + 15120 / m_log2) << (m_log2 - 4);
}

/*
 * Probability of H >= thr at every candidate beat of one frame period other than the marker's
 * own. A candidate pulse slot that lands on the real marker is a sure hit when it meets the
 * marker's pulse and a background slot otherwise; anywhere else it is a random data slot. A
 * slot fires when it fires in any aperture. The pulse of a data symbol sits in the same slot of
 * every aperture, so only the background of the apertures adds up.
 */
static void frame_false_hits(int m_log2, double kb, int apertures, double *per_frame,
                             double *per_position, double *expected) {
  int slots = 1 << m_log2;
  int beats = frame_beats(m_log2);
  int marker_slots = MARKER_SYMS * slots;
  double q_bg = 1.0 - exp(-apertures * kb);
  double q_data = 1.0 / slots + (1.0 - 1.0 / slots) * q_bg;
  double log_none[MAX_THR + 1];
  double data_pmf[MARKER_SYMS + 1] = {1.0};
  int offset;
  int thr;

  binomial_add(data_pmf, MARKER_SYMS, q_data);
  for (thr = MIN_THR; thr <= MAX_THR; thr++) {
    log_none[thr] = 0.0;
    per_position[thr] = tail(data_pmf, thr);
    expected[thr] = 0.0;
  }
  for (offset = 1; offset < beats; offset++) {
    /* candidates near the marker, on either side; the rest see data only */
    int shift = offset <= beats / 2 ? offset : offset - beats;
    int sure = 0;
    int background = 0;
    int data = 0;
    double pmf[MARKER_SYMS + 1] = {1.0};
    int j;
    if (abs(shift) * LANES >= marker_slots) {
      for (thr = MIN_THR; thr <= MAX_THR; thr++) {
        log_none[thr] += log1p(-per_position[thr]);
        expected[thr] += per_position[thr];
      }
      continue;
    }
    for (j = 0; j < MARKER_SYMS; j++) {
      int slot = shift * LANES + j * slots + apz_m_marker_slot(m_log2, j);
      if (slot < 0 || slot >= marker_slots) {
        data++;
      } else if (apz_m_marker_slot(m_log2, slot / slots) == slot % slots) {
        sure++;
      } else {
        background++;
      }
    }
    for (j = 0; j < sure; j++) {
      memmove(pmf + 1, pmf, MARKER_SYMS * sizeof(double));
      pmf[0] = 0.0;
    }
    binomial_add(pmf, background, q_bg);
    binomial_add(pmf, data, q_data);
    for (thr = MIN_THR; thr <= MAX_THR; thr++) {
      double p = tail(pmf, thr);
      log_none[thr] += log1p(-p);
      expected[thr] += p;
    }
  }
  for (thr = MIN_THR; thr <= MAX_THR; thr++) per_frame[thr] = -expm1(log_none[thr]);
}

/* ks is the signal summed over the apertures */
static double detection(double ks, double kb, int apertures, int thr) {
  double pmf[MARKER_SYMS + 1] = {1.0};
  binomial_add(pmf, MARKER_SYMS, 1.0 - exp(-(ks + apertures * kb)));
  return tail(pmf, thr);
}

static double lock_periods(int m_log2, double pa, double pl) {
  double marker = (double)(MARKER_SYMS << (m_log2 - 4)) / frame_beats(m_log2);
  double markers = (1.0 + pa * (1.0 - pl)) / (pa * pl);
  return 0.5 + markers + marker;
}

/* signal of each aperture in thousandths: relative signals scaled to a given sum */
static int split_signal(int apertures, int total_milli, int *ks_milli) {
  double relative_sum = 0.0;
  int sum = 0;
  int a;
  for (a = 0; a < apertures; a++) relative_sum += relative_signal[a];
  for (a = 0; a < apertures; a++) {
    ks_milli[a] = (int)lround(total_milli * relative_signal[a] / relative_sum);
    sum += ks_milli[a];
  }
  return sum;
}

/*
 * The stream of one frame from the model, as counts in slot order, first beats only. Each
 * aperture is its own channel draw of the same encoded frame, and their counts are summed.
 */
static void model_frame(int h, int seed, int apertures, const int *ks_milli, int kb_milli,
                        int beats, unsigned char *counts) {
  int beat;
  int lane;
  int a;
  apz_m_data_random(h, seed);
  apz_m_encode(h);
  memset(counts, 0, (size_t)beats * LANES);
  for (a = 0; a < apertures; a++) {
    apz_m_channel(h, seed * 7 + 3 + a * APERTURE_SEED_STEP, ks_milli[a], kb_milli, 0, 0);
    for (beat = 0; beat < beats; beat++) {
      for (lane = 0; lane < LANES; lane++) {
        int sum = counts[beat * LANES + lane] + apz_m_rx_count(h, beat, lane);
        counts[beat * LANES + lane] = (unsigned char)(sum < COUNT_MAX ? sum : COUNT_MAX);
      }
    }
  }
}

static int metric(int m_log2, const unsigned char *counts, int beat) {
  int slots = 1 << m_log2;
  int hits = 0;
  int j;
  for (j = 0; j < MARKER_SYMS; j++) {
    hits += counts[beat * LANES + j * slots + apz_m_marker_slot(m_log2, j)] != 0;
  }
  return hits;
}

/*
 * Bright frames joined back to back, H at every beat of the first frame period other than its
 * marker. A threshold is checked where at least min_positions hits are expected in the run.
 */
static void false_hit_run(int h, int m_log2, int apertures, int frames, int seed_base,
                          double min_positions, const double *per_frame, const double *expected) {
  int beats = apz_m_frame_beats(h);
  unsigned char *stream = malloc((size_t)2 * beats * LANES);
  long positions_over[MAX_THR + 1];
  long frames_over[MAX_THR + 1];
  int bright_milli[MAX_APERTURES];
  int checked = 0;
  int thr;
  int f;
  int t;
  int a;
  if (stream == NULL) {
    check(0, "frame buffer");
    return;
  }
  for (a = 0; a < apertures; a++) bright_milli[a] = (int)lround(BRIGHT_MILLI * relative_signal[a]);
  for (thr = 0; thr <= MAX_THR; thr++) positions_over[thr] = frames_over[thr] = 0;
  model_frame(h, seed_base + 1, apertures, bright_milli, MC_KB_MILLI, beats, stream);
  for (f = 0; f < frames; f++) {
    int best = 0;
    model_frame(h, seed_base + f + 2, apertures, bright_milli, MC_KB_MILLI, beats,
                stream + (size_t)beats * LANES);
    for (t = 1; t < beats; t++) {
      int h_t = metric(m_log2, stream, t);
      best = h_t > best ? h_t : best;
      for (thr = MIN_THR; thr <= h_t && thr <= MAX_THR; thr++) positions_over[thr]++;
    }
    for (thr = MIN_THR; thr <= best && thr <= MAX_THR; thr++) frames_over[thr]++;
    memcpy(stream, stream + (size_t)beats * LANES, (size_t)beats * LANES);
  }
  if (apertures == 1) {
    printf("M = %d monte carlo, %d frames at Kb = 0.01 (Ks %.0f): thr, positions over a "
           "frame (exact), frames with a hit (exact)\n",
           1 << m_log2, frames, BRIGHT_MILLI / 1000.0);
  } else {
    printf("M = %d monte carlo, %d apertures, %d frames at Kb = 0.01 an aperture (Ks %.0f in "
           "aperture 0): thr, positions over a frame (exact), frames with a hit (exact)\n",
           1 << m_log2, apertures, frames, BRIGHT_MILLI / 1000.0);
  }
  for (thr = MIN_THR; thr <= MAX_THR; thr++) {
    if (expected[thr] * frames < 0.01 && positions_over[thr] == 0) continue;
    printf("  %2d  %10.3e (%10.3e)  %8.5f (%8.5f)\n", thr, (double)positions_over[thr] / frames,
           expected[thr], (double)frames_over[thr] / frames, per_frame[thr]);
    if (expected[thr] * frames >= min_positions) {
      double ratio = (double)positions_over[thr] / frames / expected[thr];
      check(ratio > 0.8 && ratio < 1.25, "monte carlo false hits agree with the exact figure");
      checked++;
    }
  }
  check(checked > 0, "monte carlo run checks a threshold");
  free(stream);
}

/* markers detected at each threshold, from the marker beats of frames at the given signals */
static void detection_run(int h, int m_log2, int apertures, const int *ks_milli, int frames,
                          int seed_base, long *detected) {
  int marker_beats = apz_m_marker_beats(h);
  unsigned char *stream = malloc((size_t)marker_beats * LANES);
  int thr;
  int f;
  for (thr = 0; thr <= MAX_THR; thr++) detected[thr] = 0;
  if (stream == NULL) {
    check(0, "marker buffer");
    return;
  }
  for (f = 0; f < frames; f++) {
    int h_0;
    model_frame(h, seed_base + f, apertures, ks_milli, MC_KB_MILLI, marker_beats, stream);
    h_0 = metric(m_log2, stream, 0);
    for (thr = MIN_THR; thr <= h_0 && thr <= MAX_THR; thr++) detected[thr]++;
  }
  free(stream);
}

static void detection_check(long detected, int frames, double p) {
  double sigma = sqrt(p * (1.0 - p) / frames);
  check(fabs((double)detected / frames - p) < 4.0 * sigma + 1.0 / frames,
        "monte carlo detection agrees with the exact figure");
}

int main(void) {
  int m_log2;
  int idx;

  printf("marker false hits on random data, bright signal, frame-period candidates\n");
  for (m_log2 = 4; m_log2 <= 7; m_log2++) {
    double per_frame[N_KB][MAX_THR + 1];
    double per_position[N_KB][MAX_THR + 1];
    double expected[N_KB][MAX_THR + 1];
    int acq = -1;
    int lock = -1;
    int thr;
    int k;
    idx = m_log2 - 4;
    for (k = 0; k < N_KB; k++) {
      frame_false_hits(m_log2, kb_list[k], 1, per_frame[k], per_position[k], expected[k]);
    }
    printf("\nM = %d, %d candidate positions a frame\n", 1 << m_log2, frame_beats(m_log2) - 1);
    printf("thr   per frame Kb=0   Kb=0.01    Kb=0.05  | per position Kb=0  Kb=0.01    Kb=0.05  | "
           "detect Ks=1  Ks=2   Ks=4\n");
    for (thr = MIN_THR; thr <= MAX_THR; thr++) {
      printf("%3d  %10.2e %10.2e %10.2e  | %10.2e %10.2e %10.2e  |  %6.4f %6.4f %6.4f\n", thr,
             per_frame[0][thr], per_frame[1][thr], per_frame[2][thr], per_position[0][thr],
             per_position[1][thr], per_position[2][thr], detection(1.0, 0.01, 1, thr),
             detection(2.0, 0.01, 1, thr), detection(4.0, 0.01, 1, thr));
      if (acq < 0 && per_frame[KB_DESIGN][thr] < TARGET) acq = thr;
      if (lock < 0 && per_position[KB_DESIGN][thr] < TARGET) lock = thr;
    }
    printf("M = %d: ACQ_THR %d (specification %d), false hits a frame %.1e, detection at Ks = 1 "
           "%.4f; LOCK_THR %d (specification %d), detection at Ks = 1 %.4f\n",
           1 << m_log2, acq, spec_acq[idx], per_frame[KB_DESIGN][acq],
           detection(1.0, 0.01, 1, acq), lock, spec_lock[idx], detection(1.0, 0.01, 1, lock));
    check(acq == spec_acq[idx], "ACQ_THR agrees with the specification");
    check(lock == spec_lock[idx], "LOCK_THR agrees with the specification");

    /* expected frame periods of clean input to lock, start uniform over the period */
    {
      double marker = (double)(MARKER_SYMS << (m_log2 - 4)) / frame_beats(m_log2);
      double ks_list[4] = {1.0, 2.0, 4.0, 1e9};
      int s;
      printf("M = %d: frame periods from the start of input to LOCK (mean, worst without a "
             "miss):",
             1 << m_log2);
      for (s = 0; s < 4; s++) {
        double pa = s < 3 ? detection(ks_list[s], 0.01, 1, acq) : 1.0;
        double pl = s < 3 ? detection(ks_list[s], 0.01, 1, lock) : 1.0;
        if (s < 3) {
          printf(" Ks=%.0f %.3f", ks_list[s], lock_periods(m_log2, pa, pl));
        } else {
          printf(" clean %.3f, worst %.3f\n", lock_periods(m_log2, pa, pl),
                 2.0 + marker - 1.0 / frame_beats(m_log2));
        }
      }
    }

    /* monte carlo on the model's encoder and channel, two frames back to back */
    {
      int h = apz_m_new(m_log2, 0, 4, 7, 8, 8, 32);
      long detected[3][MAX_THR + 1];
      int s;
      if (h < 0) {
        printf("FAIL model context\n");
        return 1;
      }
      false_hit_run(h, m_log2, 1, mc_frames[idx], 0, 30.0, per_frame[1], expected[1]);

      for (s = 0; s < 3; s++) {
        int ks_milli = 1000 << s;
        detection_run(h, m_log2, 1, &ks_milli, det_frames, 100000, detected[s]);
      }
      printf("M = %d monte carlo detection, %d markers a signal level: ACQ_THR %d at Ks = 1, 2, "
             "4: %.4f %.4f %.4f (exact %.4f %.4f %.4f); LOCK_THR %d: %.4f %.4f %.4f\n",
             1 << m_log2, det_frames, acq, (double)detected[0][acq] / det_frames,
             (double)detected[1][acq] / det_frames, (double)detected[2][acq] / det_frames,
             detection(1.0, 0.01, 1, acq), detection(2.0, 0.01, 1, acq),
             detection(4.0, 0.01, 1, acq), lock, (double)detected[0][lock] / det_frames,
             (double)detected[1][lock] / det_frames, (double)detected[2][lock] / det_frames);
      detection_check(detected[0][acq], det_frames, detection(1.0, 0.01, 1, acq));
      apz_m_free(h);
    }
  }

  printf("\nmarker thresholds for one to four apertures at Kb = 0.01 an aperture, bright signal; "
         "detection at Ks = 1 summed over the apertures (split 1.0 : 0.8 : 0.6 : 0.4) and at Ks "
         "= 1, 0.8, 0.6, 0.4\n");
  for (m_log2 = 4; m_log2 <= 7; m_log2++) {
    int acq_of[MAX_APERTURES];
    int lock_of[MAX_APERTURES];
    int apertures;
    idx = m_log2 - 4;
    for (apertures = 1; apertures <= MAX_APERTURES; apertures++) {
      double per_frame[MAX_THR + 1];
      double per_position[MAX_THR + 1];
      double expected[MAX_THR + 1];
      double relative_sum = 0.0;
      int acq = -1;
      int lock = -1;
      int thr;
      int a;
      for (a = 0; a < apertures; a++) relative_sum += relative_signal[a];
      frame_false_hits(m_log2, kb_list[KB_DESIGN], apertures, per_frame, per_position, expected);
      printf("\nM = %d, %d aperture%s\nthr   per frame  per position | detect Ks=1 summed  "
             "relative\n",
             1 << m_log2, apertures, apertures > 1 ? "s" : "");
      for (thr = MIN_THR; thr <= MAX_THR; thr++) {
        printf("%3d  %10.2e  %10.2e   |  %6.4f  %6.4f\n", thr, per_frame[thr], per_position[thr],
               detection(1.0, 0.01, apertures, thr),
               detection(relative_sum, 0.01, apertures, thr));
        if (acq < 0 && per_frame[thr] < TARGET) acq = thr;
        if (lock < 0 && per_position[thr] < TARGET) lock = thr;
      }
      if (acq < 0 || lock < 0) {
        check(0, "a threshold meets the false-hit target");
        return 1;
      }
      acq_of[apertures - 1] = acq;
      lock_of[apertures - 1] = lock;
      {
        struct aperture_row *row = &summary[apertures - 1][idx];
        row->acq = acq;
        row->lock = lock;
        row->acq_false = per_frame[acq];
        row->lock_false = per_position[lock];
        row->acq_miss = 1.0 - detection(1.0, 0.01, apertures, acq);
        row->lock_miss = 1.0 - detection(1.0, 0.01, apertures, lock);
        row->lock_periods = lock_periods(m_log2, detection(1.0, 0.01, apertures, acq),
                                         detection(1.0, 0.01, apertures, lock));
        row->reset_acq_false = per_frame[spec_acq[idx]];
        row->reset_lock_false = per_position[spec_lock[idx]];
      }
      printf("M = %d, %d aperture%s: ACQ_THR %d (stated %d), false hits a frame %.1e, miss at Ks "
             "= 1 summed %.2e, relative %.2e; LOCK_THR %d (stated %d), false hit a position "
             "%.1e, miss at Ks = 1 summed %.2e, relative %.2e; frame periods to LOCK at Ks = 1 "
             "summed %.3f, relative %.3f\n",
             1 << m_log2, apertures, apertures > 1 ? "s" : "", acq,
             apertures > 1 ? aperture_acq[apertures - 2][idx] : spec_acq[idx], per_frame[acq],
             1.0 - detection(1.0, 0.01, apertures, acq),
             1.0 - detection(relative_sum, 0.01, apertures, acq), lock,
             apertures > 1 ? aperture_lock[apertures - 2][idx] : spec_lock[idx],
             per_position[lock], 1.0 - detection(1.0, 0.01, apertures, lock),
             1.0 - detection(relative_sum, 0.01, apertures, lock),
             lock_periods(m_log2, detection(1.0, 0.01, apertures, acq),
                          detection(1.0, 0.01, apertures, lock)),
             lock_periods(m_log2, detection(relative_sum, 0.01, apertures, acq),
                          detection(relative_sum, 0.01, apertures, lock)));
      if (apertures == 1) {
        check(acq == spec_acq[idx] && lock == spec_lock[idx],
              "one aperture keeps the thresholds of the specification");
      } else {
        check(acq == aperture_acq[apertures - 2][idx],
              "ACQ_THR agrees with the value stated for the apertures");
        check(lock == aperture_lock[apertures - 2][idx],
              "LOCK_THR agrees with the value stated for the apertures");
        check(acq >= acq_of[apertures - 2] && lock >= lock_of[apertures - 2],
              "thresholds do not fall with more apertures");
      }

      if (apertures > 1) {
        int h = apz_m_new(m_log2, 0, 4, 7, 8, 8, 32);
        if (h < 0) {
          printf("FAIL model context\n");
          return 1;
        }
        false_hit_run(h, m_log2, apertures, aperture_frames[idx],
                      apertures * APERTURE_RUN_SEED, APERTURE_MIN_POSITIONS, per_frame, expected);

        /* detection does not depend on M, so one order carries the run */
        if (m_log2 == 4) {
          long detected[MAX_THR + 1];
          int ks_milli[MAX_APERTURES];
          double ks = split_signal(apertures, 1000, ks_milli) / 1000.0;
          detection_run(h, m_log2, apertures, ks_milli, aperture_det_frames,
                        apertures * APERTURE_RUN_SEED + APERTURE_RUN_SEED / 2, detected);
          printf("M = %d monte carlo detection, %d apertures, %d markers at Ks = %.3f summed:",
                 1 << m_log2, apertures, aperture_det_frames, ks);
          for (thr = acq - 4; thr <= acq + 1 && thr <= MAX_THR; thr++) {
            printf(" thr %d %.4f (exact %.4f)", thr, (double)detected[thr] / aperture_det_frames,
                   detection(ks, 0.01, apertures, thr));
          }
          printf("\n");
          detection_check(detected[acq], aperture_det_frames, detection(ks, 0.01, apertures, acq));
          detection_check(detected[lock], aperture_det_frames,
                          detection(ks, 0.01, apertures, lock));
        }
        apz_m_free(h);
      }
    }
  }
  printf("\nthresholds at Kb = 0.01 an aperture, bright signal for false hits, Ks = 1 summed over "
         "the apertures for misses and frame periods to LOCK; after the bar, false hits at the "
         "reset values of one aperture\n");
  printf("%9s  %3s  %7s  %8s  %8s  %8s  %10s  %8s  %7s  |  %9s  %10s\n", "apertures", "M",
         "ACQ_THR", "a frame", "miss", "LOCK_THR", "a position", "miss", "to LOCK", "a frame",
         "a position");
  {
    int apertures;
    for (apertures = 1; apertures <= MAX_APERTURES; apertures++) {
      for (idx = 0; idx < 4; idx++) {
        const struct aperture_row *row = &summary[apertures - 1][idx];
        printf("%9d  %3d  %7d  %8.1e  %8.2e  %8d  %10.1e  %8.2e  %7.3f  |  %9.1e  %10.1e\n",
               apertures, 16 << idx, row->acq, row->acq_false, row->acq_miss, row->lock,
               row->lock_false, row->lock_miss, row->lock_periods, row->reset_acq_false,
               row->reset_lock_false);
      }
    }
  }
  printf("%d passed, %d failed\n", passed, failed);
  return failed != 0 || passed == 0;
}
