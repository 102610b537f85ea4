#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "apz_model.h"

#define MARKER_SYMS 32
#define LANES 16
#define MIN_THR 6
#define MAX_THR 22
#define N_KB 3
#define TARGET 1e-6
#define KB_DESIGN 1
#define BRIGHT_MILLI 30000
#define MC_KB_MILLI 10

static const double kb_list[N_KB] = {0.0, 0.01, 0.05};
static const int spec_acq[4] = {16, 14, 12, 11};
static const int spec_lock[4] = {13, 10, 9, 8};
static const int mc_frames[4] = {3000, 2000, 1200, 800};
static const int det_frames = 2000;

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
 * marker's pulse and a background slot otherwise; anywhere else it is a random data slot.
 */
static void frame_false_hits(int m_log2, double kb, double *per_frame, double *per_position,
                             double *expected) {
  int slots = 1 << m_log2;
  int beats = frame_beats(m_log2);
  int marker_slots = MARKER_SYMS * slots;
  double q_bg = 1.0 - exp(-kb);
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

static double detection(double ks, double kb, int thr) {
  double pmf[MARKER_SYMS + 1] = {1.0};
  binomial_add(pmf, MARKER_SYMS, 1.0 - exp(-(ks + kb)));
  return tail(pmf, thr);
}

/* the stream of one frame from the model, as counts in slot order */
static void model_frame(int h, int seed, int ks_milli, int kb_milli, unsigned char *counts) {
  int beats = apz_m_frame_beats(h);
  int beat;
  int lane;
  apz_m_data_random(h, seed);
  apz_m_encode(h);
  apz_m_channel(h, seed * 7 + 3, ks_milli, kb_milli, 0, 0);
  for (beat = 0; beat < beats; beat++) {
    for (lane = 0; lane < LANES; lane++) {
      counts[beat * LANES + lane] = (unsigned char)apz_m_rx_count(h, beat, lane);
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
      frame_false_hits(m_log2, kb_list[k], per_frame[k], per_position[k], expected[k]);
    }
    printf("\nM = %d, %d candidate positions a frame\n", 1 << m_log2, frame_beats(m_log2) - 1);
    printf("thr   per frame Kb=0   Kb=0.01    Kb=0.05  | per position Kb=0  Kb=0.01    Kb=0.05  | "
           "detect Ks=1  Ks=2   Ks=4\n");
    for (thr = MIN_THR; thr <= MAX_THR; thr++) {
      printf("%3d  %10.2e %10.2e %10.2e  | %10.2e %10.2e %10.2e  |  %6.4f %6.4f %6.4f\n", thr,
             per_frame[0][thr], per_frame[1][thr], per_frame[2][thr], per_position[0][thr],
             per_position[1][thr], per_position[2][thr], detection(1.0, 0.01, thr),
             detection(2.0, 0.01, thr), detection(4.0, 0.01, thr));
      if (acq < 0 && per_frame[KB_DESIGN][thr] < TARGET) acq = thr;
      if (lock < 0 && per_position[KB_DESIGN][thr] < TARGET) lock = thr;
    }
    printf("M = %d: ACQ_THR %d (specification %d), false hits a frame %.1e, detection at Ks = 1 "
           "%.4f; LOCK_THR %d (specification %d), detection at Ks = 1 %.4f\n",
           1 << m_log2, acq, spec_acq[idx], per_frame[KB_DESIGN][acq],
           detection(1.0, 0.01, acq), lock, spec_lock[idx], detection(1.0, 0.01, lock));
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
        double pa = s < 3 ? detection(ks_list[s], 0.01, acq) : 1.0;
        double pl = s < 3 ? detection(ks_list[s], 0.01, lock) : 1.0;
        double markers = (1.0 + pa * (1.0 - pl)) / (pa * pl);
        if (s < 3) {
          printf(" Ks=%.0f %.3f", ks_list[s], 0.5 + markers + marker);
        } else {
          printf(" clean %.3f, worst %.3f\n", 0.5 + markers + marker,
                 2.0 + marker - 1.0 / frame_beats(m_log2));
        }
      }
    }

    /* monte carlo on the model's encoder and channel, two frames back to back */
    {
      int h = apz_m_new(m_log2, 0, 4, 7, 8, 8, 32);
      int beats = apz_m_frame_beats(h);
      unsigned char *stream = malloc((size_t)2 * beats * LANES);
      long positions_over[MAX_THR + 1];
      long frames_over[MAX_THR + 1];
      long detected[3][MAX_THR + 1];
      int frames = mc_frames[idx];
      int f;
      int t;
      int s;
      if (h < 0 || stream == NULL) {
        printf("FAIL model context\n");
        return 1;
      }
      for (thr = 0; thr <= MAX_THR; thr++) {
        positions_over[thr] = frames_over[thr] = 0;
        for (s = 0; s < 3; s++) detected[s][thr] = 0;
      }
      model_frame(h, 1, BRIGHT_MILLI, MC_KB_MILLI, stream);
      for (f = 0; f < frames; f++) {
        int best = 0;
        model_frame(h, f + 2, BRIGHT_MILLI, MC_KB_MILLI, stream + (size_t)beats * LANES);
        for (t = 1; t < beats; t++) {
          int h_t = metric(m_log2, stream, t);
          best = h_t > best ? h_t : best;
          for (thr = MIN_THR; thr <= h_t && thr <= MAX_THR; thr++) positions_over[thr]++;
        }
        for (thr = MIN_THR; thr <= best && thr <= MAX_THR; thr++) frames_over[thr]++;
        memcpy(stream, stream + (size_t)beats * LANES, (size_t)beats * LANES);
      }
      printf("M = %d monte carlo, %d frames at Kb = 0.01 (Ks %.0f): thr, positions over a "
             "frame (exact), frames with a hit (exact)\n",
             1 << m_log2, frames, BRIGHT_MILLI / 1000.0);
      for (thr = MIN_THR; thr <= MAX_THR; thr++) {
        if (expected[1][thr] * frames < 0.01 && positions_over[thr] == 0) continue;
        printf("  %2d  %10.3e (%10.3e)  %8.5f (%8.5f)\n", thr, (double)positions_over[thr] / frames,
               expected[1][thr], (double)frames_over[thr] / frames, per_frame[1][thr]);
        if (expected[1][thr] * frames >= 30.0) {
          double ratio = (double)positions_over[thr] / frames / expected[1][thr];
          check(ratio > 0.8 && ratio < 1.25, "monte carlo false hits agree with the exact figure");
        }
      }

      for (s = 0; s < 3; s++) {
        int ks_milli = 1000 << s;
        for (f = 0; f < det_frames; f++) {
          int h_0;
          model_frame(h, 100000 + f, ks_milli, MC_KB_MILLI, stream);
          h_0 = metric(m_log2, stream, 0);
          for (thr = MIN_THR; thr <= h_0 && thr <= MAX_THR; thr++) detected[s][thr]++;
        }
      }
      printf("M = %d monte carlo detection, %d markers a signal level: ACQ_THR %d at Ks = 1, 2, "
             "4: %.4f %.4f %.4f (exact %.4f %.4f %.4f); LOCK_THR %d: %.4f %.4f %.4f\n",
             1 << m_log2, det_frames, acq, (double)detected[0][acq] / det_frames,
             (double)detected[1][acq] / det_frames, (double)detected[2][acq] / det_frames,
             detection(1.0, 0.01, acq), detection(2.0, 0.01, acq), detection(4.0, 0.01, acq),
             lock, (double)detected[0][lock] / det_frames, (double)detected[1][lock] / det_frames,
             (double)detected[2][lock] / det_frames);
      {
        double p = detection(1.0, 0.01, acq);
        double sigma = sqrt(p * (1.0 - p) / det_frames);
        check(fabs((double)detected[0][acq] / det_frames - p) < 4.0 * sigma + 1.0 / det_frames,
              "monte carlo detection agrees with the exact figure");
      }
      free(stream);
      apz_m_free(h);
    }
  }
  printf("%d passed, %d failed\n", passed, failed);
  return failed != 0 || passed == 0;
}
