#include <math.h>
#include <stddef.h>

#include "apz_model_internal.h"

#define COUNT_MAX 15

/* cumulative poisson probabilities of 0 .. 14, anything above saturates */
static void poisson_cdf(double mean, double *cdf) {
  double term = exp(-mean);
  double sum = term;
  int n;
  cdf[0] = sum;
  for (n = 1; n < COUNT_MAX; n++) {
    term *= mean / n;
    sum += term;
    cdf[n] = sum;
  }
}

static int poisson_draw(struct apz_prng *prng, const double *cdf) {
  double u = apz_prng_uniform(prng);
  int n;
  for (n = 0; n < COUNT_MAX; n++) {
    if (u < cdf[n]) {
      return n;
    }
  }
  return COUNT_MAX;
}

/*
 * A burst starts in a beat with probability burst_ppm / 1e6 at a uniformly
 * drawn lane and erases burst_slots consecutive slots from there, running on
 * into later beats. A detection (count of 1 or more in a slot that is not
 * erased) erases the next dead_slots slots of the aperture, and counts drawn
 * in those slots neither detect nor extend the dead time. Erased slots keep
 * their drawn counts, which the receiver must ignore. The erasures never
 * change the draws, so dead time 0 gives the stream of the plain channel.
 */
void apz_channel_poisson(struct apz_context *c, int aperture, uint64_t seed, double ks, double kb,
                         int burst_ppm, int burst_slots, int dead_slots) {
  struct apz_prng prng;
  double cdf_pulse[COUNT_MAX];
  double cdf_empty[COUNT_MAX];
  uint8_t *count = &c->rx_count[(size_t)aperture * c->frame_beats * APZ_LANES];
  uint8_t *erased = &c->rx_erased[(size_t)aperture * c->frame_beats * APZ_LANES];
  int remaining = 0;
  int dead = 0;
  int beat;
  int lane;

  apz_prng_seed(&prng, seed);
  poisson_cdf(ks + kb, cdf_pulse);
  poisson_cdf(kb, cdf_empty);

  for (beat = 0; beat < c->frame_beats; beat++) {
    int start = APZ_LANES;
    if (burst_ppm > 0 && burst_slots > 0 && apz_prng_uniform(&prng) * 1e6 < burst_ppm) {
      start = (int)(apz_prng_next(&prng) % APZ_LANES);
    }
    for (lane = 0; lane < APZ_LANES; lane++) {
      int index = beat * APZ_LANES + lane;
      const double *cdf = apz_tx_pulse(c, beat, lane) ? cdf_pulse : cdf_empty;
      if (lane == start && remaining < burst_slots) {
        remaining = burst_slots;
      }
      count[index] = (uint8_t)poisson_draw(&prng, cdf);
      erased[index] = remaining > 0 || dead > 0;
      if (remaining > 0) {
        remaining--;
      }
      if (dead > 0) {
        dead--;
      } else if (!erased[index] && count[index] > 0) {
        dead = dead_slots;
      }
    }
  }
  c->ks[aperture] = ks;
  c->kb[aperture] = kb;
  c->received = 1;
}

void apz_channel_clean(struct apz_context *c, int pulse) {
  int beat;
  int lane;
  for (beat = 0; beat < c->frame_beats; beat++) {
    for (lane = 0; lane < APZ_LANES; lane++) {
      int index = beat * APZ_LANES + lane;
      c->rx_count[index] = (uint8_t)(apz_tx_pulse(c, beat, lane) ? pulse : 0);
      c->rx_erased[index] = 0;
    }
  }
  c->received = 1;
}

