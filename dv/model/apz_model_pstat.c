#include <string.h>

#include "apz_model_internal.h"

static void compress_symbol(const struct apz_context *c, int k, struct apz_symbol_stats *stats) {
  int base = (c->marker_beats + k * c->beats_per_symbol) * APZ_LANES;
  int nonzero = 0;
  int slot;
  int n;

  memset(stats, 0, sizeof(*stats));

  for (slot = 0; slot < c->slots; slot++) {
    int count = c->rx_count[base + slot];

    /* erasure span */
    if (c->rx_erased[base + slot]) {
      if (!stats->span_valid) {
        stats->span_valid = 1;
        stats->span_first = (uint8_t)slot;
      }
      stats->span_last = (uint8_t)slot;
      continue;
    }
    if (count == 0) {
      continue;
    }
    nonzero++;

    /*
     * insertion into the count-descending list; slots arrive in ascending
     * order, so an equal count stays behind the earlier slot
     */
    for (n = (nonzero <= c->nz_max ? nonzero : c->nz_max + 1) - 1; n > 0; n--) {
      if (stats->pair_count[n - 1] >= count) {
        break;
      }
      if (n < c->nz_max) {
        stats->pair_slot[n] = stats->pair_slot[n - 1];
        stats->pair_count[n] = stats->pair_count[n - 1];
      }
    }
    if (n < c->nz_max) {
      stats->pair_slot[n] = (uint8_t)slot;
      stats->pair_count[n] = (uint8_t)count;
    }
  }
  stats->overflow = nonzero > c->nz_max;
}

void apz_compress(struct apz_context *c) {
  int k;
  for (k = 0; k < c->symbols; k++) {
    compress_symbol(c, k, &c->stats[k]);
  }
  c->compressed = 1;
}
