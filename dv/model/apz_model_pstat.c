#include <string.h>

#include "apz_model_internal.h"

static void compress_symbol(const struct apz_context *c, int k, struct apz_symbol_stats *stats) {
  int base = (c->marker_beats + k * c->beats_per_symbol) * APZ_LANES;
  int fired = 0;
  int slot;
  int a;
  int n;

  memset(stats, 0, sizeof(*stats));

  for (slot = 0; slot < c->slots; slot++) {
    int metric = 0;
    int any = 0;

    for (a = 0; a < APZ_APERTURES; a++) {
      int erased;
      int count = apz_rx_at(c, a, base + slot, &erased);

      /* erasure span */
      if (erased) {
        if (!stats->span_valid[a]) {
          stats->span_valid[a] = 1;
          stats->span_first[a] = (uint8_t)slot;
        }
        stats->span_last[a] = (uint8_t)slot;
        continue;
      }
      if (count > 0) {
        any = 1;
        metric += count * c->scale[a];
      }
    }
    if (!any) {
      continue;
    }
    if (metric > APZ_METRIC_MAX) {
      metric = APZ_METRIC_MAX;
    }
    fired++;

    /*
     * insertion into the metric-descending list; slots arrive in ascending
     * order, so an equal metric stays behind the earlier slot
     */
    for (n = (fired <= c->nz_max ? fired : c->nz_max + 1) - 1; n > 0; n--) {
      if (stats->pair_metric[n - 1] >= metric) {
        break;
      }
      if (n < c->nz_max) {
        stats->pair_slot[n] = stats->pair_slot[n - 1];
        stats->pair_metric[n] = stats->pair_metric[n - 1];
      }
    }
    if (n < c->nz_max) {
      stats->pair_slot[n] = (uint8_t)slot;
      stats->pair_metric[n] = (uint16_t)metric;
    }
  }
  stats->overflow = fired > c->nz_max;

  /* a span over the whole symbol adds a constant, so it is dropped */
  for (a = 0; a < APZ_APERTURES; a++) {
    if (stats->span_valid[a] && stats->span_first[a] == 0 &&
        stats->span_last[a] == c->slots - 1) {
      stats->span_valid[a] = 0;
      stats->span_first[a] = 0;
      stats->span_last[a] = 0;
    }
  }
}

void apz_compress(struct apz_context *c) {
  int k;
  for (k = 0; k < c->symbols; k++) {
    compress_symbol(c, k, &c->stats[k]);
  }
  c->compressed = 1;
}
