#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "apz_model_internal.h"

static struct apz_context *contexts[APZ_MAX_HANDLES];
static int decodes_run;

struct apz_context *apz_ctx(int h, const char *func) {
  if (h < 0 || h >= APZ_MAX_HANDLES || !contexts[h] || !contexts[h]->in_use) {
    apz_fail(func, "handle %d is not live", h);
  }
  return contexts[h];
}

static void *allocate(size_t bytes) {
  void *memory = calloc(1, bytes);
  if (!memory) {
    apz_fail("apz_m_new", "out of memory");
  }
  return memory;
}

static void need(int condition, const char *func, const char *what) {
  if (!condition) {
    apz_fail(func, "%s", what);
  }
}

static void release(struct apz_context *c) {
  free(c->rx_count);
  free(c->rx_erased);
  free(c->stats);
  free(c->metric);
  free(c->ext);
  free(c->decision);
  free(c->inner_alpha);
  free(c->inner_beta);
  free(c->outer_alpha);
  free(c->outer_beta);
  free(c);
}

/* contexts */

int apz_m_new(int m_log2, int rate23, int nz_max, int llr_w, int sm_w, int n_outer, int win_len) {
  struct apz_context *c;
  int h;
  int t;

  if (m_log2 < 4 || m_log2 > 7 || (rate23 != 0 && rate23 != 1) || nz_max < 2 || nz_max > 8 ||
      llr_w < 5 || llr_w > 8 || sm_w < 5 || sm_w > 10 ||
      (n_outer != 4 && n_outer != 8 && n_outer != 16) || win_len != APZ_WIN_LEN) {
    return -1;
  }
  for (h = 0; h < APZ_MAX_HANDLES; h++) {
    if (!contexts[h]) {
      break;
    }
  }
  if (h == APZ_MAX_HANDLES) {
    apz_fail("apz_m_new", "more than %d live handles", APZ_MAX_HANDLES);
  }

  apz_tables_init();
  c = (struct apz_context *)allocate(sizeof(*c));
  c->in_use = 1;
  c->m_log2 = m_log2;
  c->slots = 1 << m_log2;
  c->rate23 = rate23;
  c->nz_max = nz_max;
  c->llr_w = llr_w;
  c->sm_w = sm_w;
  c->n_outer = n_outer;
  c->win_len = win_len;

  c->data_bytes = rate23 ? 1255 : 940;
  c->data_bits = 8 * c->data_bytes;
  c->info_bits = c->data_bits + 40;
  c->symbols = APZ_CODED_BITS / m_log2;
  c->beats_per_symbol = c->slots / APZ_LANES;
  c->marker_beats = APZ_MARKER_SYMBOLS * c->beats_per_symbol;
  c->frame_beats = c->marker_beats + c->symbols * c->beats_per_symbol;

  for (t = 0; t < c->info_bits; t++) {
    if (!rate23) {
      c->step_x0[t] = (int16_t)(2 * t);
      c->step_x1[t] = (int16_t)(2 * t + 1);
    } else if (t % 2 == 0) {
      c->step_x0[t] = (int16_t)(3 * (t / 2));
      c->step_x1[t] = (int16_t)(3 * (t / 2) + 1);
    } else {
      c->step_x0[t] = -1;
      c->step_x1[t] = (int16_t)(3 * (t / 2) + 2);
    }
  }

  c->rx_count = (uint8_t *)allocate((size_t)APZ_APERTURES * c->frame_beats * APZ_LANES);
  c->rx_erased = (uint8_t *)allocate((size_t)APZ_APERTURES * c->frame_beats * APZ_LANES);
  memset(&c->rx_erased[(size_t)c->frame_beats * APZ_LANES], 1,
         (size_t)(APZ_APERTURES - 1) * c->frame_beats * APZ_LANES);
  c->ap_mask = 1;
  c->stats = (struct apz_symbol_stats *)allocate(sizeof(struct apz_symbol_stats) * c->symbols);
  c->metric = (uint16_t *)allocate(sizeof(uint16_t) * c->symbols * c->slots);
  c->ext = (int8_t *)allocate((size_t)(APZ_MAX_PASSES + 1) * APZ_CODED_BITS);
  c->decision = (uint8_t *)allocate((size_t)APZ_MAX_ITERATIONS * APZ_MAX_INFO_BITS);
  c->inner_alpha = (int16_t *)allocate(sizeof(int16_t) * APZ_MAX_ITERATIONS * (c->symbols + 1));
  c->inner_beta = (int16_t *)allocate(sizeof(int16_t) * APZ_MAX_ITERATIONS * (c->symbols + 1));
  c->outer_alpha =
      (int16_t *)allocate(sizeof(int16_t) * APZ_MAX_ITERATIONS * 4 * (c->info_bits + 1));
  c->outer_beta =
      (int16_t *)allocate(sizeof(int16_t) * APZ_MAX_ITERATIONS * 4 * (c->info_bits + 1));

  contexts[h] = c;
  return h;
}

void apz_m_free(int h) {
  struct apz_context *c = apz_ctx(h, "apz_m_free");
  release(c);
  contexts[h] = NULL;
}

/* frame data and encoder */

static void data_changed(struct apz_context *c) {
  c->encoded = 0;
}

int apz_m_data_bytes(int h) {
  return apz_ctx(h, "apz_m_data_bytes")->data_bytes;
}

void apz_m_data_random(int h, int seed) {
  struct apz_context *c = apz_ctx(h, "apz_m_data_random");
  struct apz_prng prng;
  int i;
  apz_prng_seed(&prng, (uint64_t)(uint32_t)seed ^ 0x64617461ull);
  for (i = 0; i < c->data_bytes; i++) {
    c->data[i] = (uint8_t)(apz_prng_next(&prng) >> 56);
  }
  data_changed(c);
}

void apz_m_set_data_byte(int h, int idx, int val) {
  struct apz_context *c = apz_ctx(h, "apz_m_set_data_byte");
  apz_check_range("apz_m_set_data_byte", "idx", idx, 0, c->data_bytes - 1);
  apz_check_range("apz_m_set_data_byte", "val", val, 0, 255);
  c->data[idx] = (uint8_t)val;
  data_changed(c);
}

int apz_m_data_byte(int h, int idx) {
  struct apz_context *c = apz_ctx(h, "apz_m_data_byte");
  apz_check_range("apz_m_data_byte", "idx", idx, 0, c->data_bytes - 1);
  return c->data[idx];
}

void apz_m_encode(int h) {
  apz_encode(apz_ctx(h, "apz_m_encode"));
}

static struct apz_context *encoded_ctx(int h, const char *func) {
  struct apz_context *c = apz_ctx(h, func);
  need(c->encoded, func, "frame not encoded since the data last changed");
  return c;
}

int apz_m_info_bit(int h, int t) {
  struct apz_context *c = encoded_ctx(h, "apz_m_info_bit");
  apz_check_range("apz_m_info_bit", "t", t, 0, c->info_bits - 1);
  return c->info[t];
}

int apz_m_coded_bit(int h, int x) {
  struct apz_context *c = encoded_ctx(h, "apz_m_coded_bit");
  apz_check_range("apz_m_coded_bit", "x", x, 0, APZ_CODED_BITS - 1);
  return c->coded[x];
}

int apz_m_inner_bit(int h, int y) {
  struct apz_context *c = encoded_ctx(h, "apz_m_inner_bit");
  apz_check_range("apz_m_inner_bit", "y", y, 0, APZ_CODED_BITS - 1);
  return c->inner[y];
}

int apz_m_sym_slot(int h, int k) {
  struct apz_context *c = encoded_ctx(h, "apz_m_sym_slot");
  apz_check_range("apz_m_sym_slot", "k", k, 0, c->symbols - 1);
  return c->sym_slot[k];
}

int apz_m_frame_beats(int h) {
  return apz_ctx(h, "apz_m_frame_beats")->frame_beats;
}

int apz_m_tx_count(int h, int beat, int lane, int pulse) {
  struct apz_context *c = encoded_ctx(h, "apz_m_tx_count");
  apz_check_range("apz_m_tx_count", "beat", beat, 0, c->frame_beats - 1);
  apz_check_range("apz_m_tx_count", "lane", lane, 0, APZ_LANES - 1);
  return apz_tx_pulse(c, beat, lane) ? pulse : 0;
}

/* channel */

static void results_stale(struct apz_context *c) {
  c->compressed = 0;
  c->initialized = 0;
  c->float_done = 0;
}

static void rx_changed(struct apz_context *c) {
  c->received = 1;
  results_stale(c);
}

static void channel_rates(const char *func, int a, int ks, int kb, int burst_ppm,
                          int burst_slots, int dead_slots) {
  apz_check_range(func, "a", a, 0, APZ_APERTURES - 1);
  need(ks >= 0 && kb >= 0, func, "negative photon rate");
  apz_check_range(func, "burst_ppm", burst_ppm, 0, 1000000);
  need(burst_slots >= 0, func, "negative burst length");
  need(dead_slots >= 0, func, "negative dead time");
}

/* aperture a draws from seed + 2^32 a, so aperture 0 draws what apz_m_channel draws */
static uint64_t aperture_seed(int seed, int a) {
  return (uint64_t)(uint32_t)seed + ((uint64_t)a << 32);
}

void apz_m_channel(int h, int seed, int ks_milli, int kb_milli, int burst_ppm, int burst_slots) {
  struct apz_context *c = encoded_ctx(h, "apz_m_channel");
  channel_rates("apz_m_channel", 0, ks_milli, kb_milli, burst_ppm, burst_slots, 0);
  apz_channel_poisson(c, 0, aperture_seed(seed, 0), ks_milli / 1000.0, kb_milli / 1000.0,
                      burst_ppm, burst_slots, 0);
  rx_changed(c);
}

void apz_m_channel_ap(int h, int a, int seed, int ks_milli, int kb_milli, int burst_ppm,
                      int burst_slots, int dead_slots) {
  struct apz_context *c = encoded_ctx(h, "apz_m_channel_ap");
  channel_rates("apz_m_channel_ap", a, ks_milli, kb_milli, burst_ppm, burst_slots, dead_slots);
  apz_channel_poisson(c, a, aperture_seed(seed, a), ks_milli / 1000.0, kb_milli / 1000.0,
                      burst_ppm, burst_slots, dead_slots);
  rx_changed(c);
}

void apz_m_channel_ap_micro(int h, int a, int seed, int ks_micro, int kb_micro, int burst_ppm,
                            int burst_slots, int dead_slots) {
  struct apz_context *c = encoded_ctx(h, "apz_m_channel_ap_micro");
  channel_rates("apz_m_channel_ap_micro", a, ks_micro, kb_micro, burst_ppm, burst_slots,
                dead_slots);
  apz_channel_poisson(c, a, aperture_seed(seed, a), ks_micro / 1e6, kb_micro / 1e6, burst_ppm,
                      burst_slots, dead_slots);
  rx_changed(c);
}

void apz_m_channel_clean(int h, int pulse) {
  struct apz_context *c = encoded_ctx(h, "apz_m_channel_clean");
  apz_check_range("apz_m_channel_clean", "pulse", pulse, 0, 15);
  apz_channel_clean(c, pulse);
  rx_changed(c);
}

void apz_m_ap_enable(int h, int mask) {
  struct apz_context *c = apz_ctx(h, "apz_m_ap_enable");
  apz_check_range("apz_m_ap_enable", "mask", mask, 0, (1 << APZ_APERTURES) - 1);
  c->ap_mask = mask;
  results_stale(c);
}

int apz_m_ap_enabled(int h) {
  return apz_ctx(h, "apz_m_ap_enabled")->ap_mask;
}

void apz_m_set_rates_ap(int h, int a, int ks_milli, int kb_milli) {
  struct apz_context *c = apz_ctx(h, "apz_m_set_rates_ap");
  channel_rates("apz_m_set_rates_ap", a, ks_milli, kb_milli, 0, 0, 0);
  c->ks[a] = ks_milli / 1000.0;
  c->kb[a] = kb_milli / 1000.0;
  c->float_done = 0;
}

void apz_m_set_rx_ap(int h, int a, int beat, int lane, int count, int erased) {
  struct apz_context *c = apz_ctx(h, "apz_m_set_rx_ap");
  size_t at;
  apz_check_range("apz_m_set_rx_ap", "a", a, 0, APZ_APERTURES - 1);
  apz_check_range("apz_m_set_rx_ap", "beat", beat, 0, c->frame_beats - 1);
  apz_check_range("apz_m_set_rx_ap", "lane", lane, 0, APZ_LANES - 1);
  apz_check_range("apz_m_set_rx_ap", "count", count, 0, 15);
  at = ((size_t)a * c->frame_beats + (size_t)beat) * APZ_LANES + (size_t)lane;
  c->rx_count[at] = (uint8_t)count;
  c->rx_erased[at] = erased != 0;
  rx_changed(c);
}

void apz_m_set_rx(int h, int beat, int lane, int count, int erased) {
  apz_m_set_rx_ap(h, 0, beat, lane, count, erased);
}

static struct apz_context *received_ctx(int h, const char *func, int a, int beat, int lane) {
  struct apz_context *c = apz_ctx(h, func);
  need(c->received, func, "no received stream");
  apz_check_range(func, "a", a, 0, APZ_APERTURES - 1);
  apz_check_range(func, "beat", beat, 0, c->frame_beats - 1);
  apz_check_range(func, "lane", lane, 0, APZ_LANES - 1);
  return c;
}

int apz_m_rx_count_ap(int h, int a, int beat, int lane) {
  struct apz_context *c = received_ctx(h, "apz_m_rx_count_ap", a, beat, lane);
  int erased;
  return apz_rx_at(c, a, beat * APZ_LANES + lane, &erased);
}

int apz_m_rx_erased_ap(int h, int a, int beat, int lane) {
  struct apz_context *c = received_ctx(h, "apz_m_rx_erased_ap", a, beat, lane);
  int erased;
  apz_rx_at(c, a, beat * APZ_LANES + lane, &erased);
  return erased;
}

int apz_m_rx_count(int h, int beat, int lane) {
  struct apz_context *c = received_ctx(h, "apz_m_rx_count", 0, beat, lane);
  int erased;
  return apz_rx_at(c, 0, beat * APZ_LANES + lane, &erased);
}

int apz_m_rx_erased(int h, int beat, int lane) {
  struct apz_context *c = received_ctx(h, "apz_m_rx_erased", 0, beat, lane);
  int erased;
  apz_rx_at(c, 0, beat * APZ_LANES + lane, &erased);
  return erased;
}

/* jobs */

void apz_m_set_job_ap(int h, int a, int scale, int erase) {
  struct apz_context *c = apz_ctx(h, "apz_m_set_job_ap");
  apz_check_range("apz_m_set_job_ap", "a", a, 0, APZ_APERTURES - 1);
  apz_check_range("apz_m_set_job_ap", "scale", scale, 0, APZ_SCALE_MAX);
  apz_check_range("apz_m_set_job_ap", "erase", erase, 0, APZ_METRIC_MAX);
  c->scale[a] = scale;
  c->erase[a] = erase;
  c->compressed = 0;
  c->initialized = 0;
}

int apz_m_job_scale_ap(int h, int a) {
  apz_check_range("apz_m_job_scale_ap", "a", a, 0, APZ_APERTURES - 1);
  return apz_ctx(h, "apz_m_job_scale_ap")->scale[a];
}

int apz_m_job_erase_ap(int h, int a) {
  apz_check_range("apz_m_job_erase_ap", "a", a, 0, APZ_APERTURES - 1);
  return apz_ctx(h, "apz_m_job_erase_ap")->erase[a];
}

/* partial statistics */

void apz_m_compress(int h) {
  struct apz_context *c = apz_ctx(h, "apz_m_compress");
  need(c->received, "apz_m_compress", "no received stream");
  apz_compress(c);
}

static const struct apz_symbol_stats *stats_of(int h, int k, const char *func) {
  struct apz_context *c = apz_ctx(h, func);
  need(c->compressed, func, "stream not compressed since it last changed");
  apz_check_range(func, "k", k, 0, c->symbols - 1);
  return &c->stats[k];
}

int apz_m_cs_pair_slot(int h, int k, int n) {
  const struct apz_symbol_stats *stats = stats_of(h, k, "apz_m_cs_pair_slot");
  apz_check_range("apz_m_cs_pair_slot", "n", n, 0, apz_ctx(h, "apz_m_cs_pair_slot")->nz_max - 1);
  return stats->pair_slot[n];
}

int apz_m_cs_pair_metric(int h, int k, int n) {
  const struct apz_symbol_stats *stats = stats_of(h, k, "apz_m_cs_pair_metric");
  apz_check_range("apz_m_cs_pair_metric", "n", n, 0,
                  apz_ctx(h, "apz_m_cs_pair_metric")->nz_max - 1);
  return stats->pair_metric[n];
}

int apz_m_cs_span_valid_ap(int h, int k, int a) {
  apz_check_range("apz_m_cs_span_valid_ap", "a", a, 0, APZ_APERTURES - 1);
  return stats_of(h, k, "apz_m_cs_span_valid_ap")->span_valid[a];
}

int apz_m_cs_span_first_ap(int h, int k, int a) {
  apz_check_range("apz_m_cs_span_first_ap", "a", a, 0, APZ_APERTURES - 1);
  return stats_of(h, k, "apz_m_cs_span_first_ap")->span_first[a];
}

int apz_m_cs_span_last_ap(int h, int k, int a) {
  apz_check_range("apz_m_cs_span_last_ap", "a", a, 0, APZ_APERTURES - 1);
  return stats_of(h, k, "apz_m_cs_span_last_ap")->span_last[a];
}

int apz_m_cs_span_valid(int h, int k) {
  return apz_m_cs_span_valid_ap(h, k, 0);
}

int apz_m_cs_span_first(int h, int k) {
  return apz_m_cs_span_first_ap(h, k, 0);
}

int apz_m_cs_span_last(int h, int k) {
  return apz_m_cs_span_last_ap(h, k, 0);
}

int apz_m_cs_overflow(int h, int k) {
  return stats_of(h, k, "apz_m_cs_overflow")->overflow;
}

int apz_m_cs_ovf_count(int h) {
  struct apz_context *c = apz_ctx(h, "apz_m_cs_ovf_count");
  int total = 0;
  int k;
  need(c->compressed, "apz_m_cs_ovf_count", "stream not compressed since it last changed");
  for (k = 0; k < c->symbols; k++) {
    total += c->stats[k].overflow;
  }
  return total;
}

/* fixed-point decoder */

void apz_m_dec_init_ap(int h) {
  struct apz_context *c = apz_ctx(h, "apz_m_dec_init_ap");
  need(c->received, "apz_m_dec_init_ap", "no received stream");
  apz_compress(c);
  apz_fixed_init(c);
}

void apz_m_dec_init(int h, int scale, int erase) {
  apz_check_range("apz_m_dec_init", "scale", scale, 0, APZ_SCALE_MAX);
  apz_check_range("apz_m_dec_init", "erase", erase, 0, APZ_METRIC_MAX);
  apz_m_set_job_ap(h, 0, scale, erase);
  apz_m_dec_init_ap(h);
}

int apz_m_dec_pass(int h) {
  struct apz_context *c = apz_ctx(h, "apz_m_dec_pass");
  int p;
  need(c->initialized, "apz_m_dec_pass", "decoder not initialized");
  if (c->passes >= APZ_MAX_PASSES) {
    apz_fail("apz_m_dec_pass", "more than %d passes", APZ_MAX_PASSES);
  }
  p = c->passes + 1;
  if (p % 2) {
    apz_fixed_inner_pass(c, p);
  } else {
    apz_fixed_outer_pass(c, p);
  }
  c->passes = p;
  return p;
}

static struct apz_context *pass_ctx(int h, int p, int parity, const char *func) {
  struct apz_context *c = apz_ctx(h, func);
  need(c->initialized, func, "decoder not initialized");
  if (p < 1 || p > c->passes || p % 2 != parity) {
    apz_fail(func, "pass %d is not a completed %s pass (%d passes run)", p,
             parity ? "inner" : "outer", c->passes);
  }
  return c;
}

int apz_m_ext(int h, int p, int y) {
  struct apz_context *c = apz_ctx(h, "apz_m_ext");
  need(c->initialized, "apz_m_ext", "decoder not initialized");
  apz_check_range("apz_m_ext", "p", p, 0, c->passes);
  apz_check_range("apz_m_ext", "y", y, 0, APZ_CODED_BITS - 1);
  return c->ext[p * APZ_CODED_BITS + y];
}

/* runs the passes up to p where they have not run yet */
void apz_m_ext_pass(int h, int p, char *ext) {
  struct apz_context *c = apz_ctx(h, "apz_m_ext_pass");
  need(c->initialized, "apz_m_ext_pass", "decoder not initialized");
  apz_check_range("apz_m_ext_pass", "p", p, 1, APZ_MAX_PASSES);
  while (c->passes < p) {
    apz_m_dec_pass(h);
  }
  memcpy(ext, &c->ext[p * APZ_CODED_BITS], APZ_CODED_BITS);
}

int apz_m_decodes(void) {
  return decodes_run;
}

int apz_m_dec_bit(int h, int p, int t) {
  struct apz_context *c = pass_ctx(h, p, 0, "apz_m_dec_bit");
  apz_check_range("apz_m_dec_bit", "t", t, 0, c->info_bits - 1);
  return c->decision[(p / 2 - 1) * APZ_MAX_INFO_BITS + t];
}

int apz_m_crc_ok(int h, int p) {
  struct apz_context *c = pass_ctx(h, p, 0, "apz_m_crc_ok");
  return c->crc_pass[p / 2 - 1];
}

/* restarts from the first inner pass with the metrics of the last apz_m_dec_init */
int apz_m_decode(int h, int iter_limit, int early_stop) {
  struct apz_context *c = apz_ctx(h, "apz_m_decode");
  int iteration;
  need(c->initialized, "apz_m_decode", "decoder not initialized");
  apz_check_range("apz_m_decode", "iter_limit", iter_limit, 1, APZ_MAX_ITERATIONS);
  c->passes = 0;
  decodes_run++;
  for (iteration = 1; iteration <= iter_limit; iteration++) {
    apz_m_dec_pass(h);
    apz_m_dec_pass(h);
    if (early_stop && c->crc_pass[iteration - 1]) {
      break;
    }
  }
  return c->passes / 2;
}

int apz_m_dbg_inner_alpha(int h, int p, int k) {
  struct apz_context *c = pass_ctx(h, p, 1, "apz_m_dbg_inner_alpha");
  apz_check_range("apz_m_dbg_inner_alpha", "k", k, 0, c->symbols);
  return c->inner_alpha[(p - 1) / 2 * (c->symbols + 1) + k];
}

int apz_m_dbg_inner_beta(int h, int p, int k) {
  struct apz_context *c = pass_ctx(h, p, 1, "apz_m_dbg_inner_beta");
  apz_check_range("apz_m_dbg_inner_beta", "k", k, 0, c->symbols);
  return c->inner_beta[(p - 1) / 2 * (c->symbols + 1) + k];
}

int apz_m_dbg_outer_alpha(int h, int p, int t, int s) {
  struct apz_context *c = pass_ctx(h, p, 0, "apz_m_dbg_outer_alpha");
  apz_check_range("apz_m_dbg_outer_alpha", "t", t, 0, c->info_bits);
  apz_check_range("apz_m_dbg_outer_alpha", "s", s, 1, 3);
  return c->outer_alpha[(p / 2 - 1) * 4 * (c->info_bits + 1) + 4 * t + s];
}

int apz_m_dbg_outer_beta(int h, int p, int t, int s) {
  struct apz_context *c = pass_ctx(h, p, 0, "apz_m_dbg_outer_beta");
  apz_check_range("apz_m_dbg_outer_beta", "t", t, 0, c->info_bits);
  apz_check_range("apz_m_dbg_outer_beta", "s", s, 1, 3);
  return c->outer_beta[(p / 2 - 1) * 4 * (c->info_bits + 1) + 4 * t + s];
}

/* floating-point decoder */

int apz_m_decode_float_ap(int h, int iter_limit, int early_stop) {
  struct apz_context *c = apz_ctx(h, "apz_m_decode_float_ap");
  int a;
  need(c->received, "apz_m_decode_float_ap", "no received stream");
  apz_check_range("apz_m_decode_float_ap", "iter_limit", iter_limit, 1, APZ_MAX_ITERATIONS);
  for (a = 0; a < APZ_APERTURES; a++) {
    if ((c->ap_mask >> a) & 1) {
      need(c->kb[a] > 0.0, "apz_m_decode_float_ap", "an enabled aperture has no background");
    }
  }
  return apz_float_decode(c, iter_limit, early_stop);
}

int apz_m_decode_float(int h, int ks_milli, int kb_milli, int iter_limit, int early_stop) {
  struct apz_context *c = apz_ctx(h, "apz_m_decode_float");
  need(ks_milli > 0 && kb_milli > 0, "apz_m_decode_float", "photon rates must be positive");
  c->ks[0] = ks_milli / 1000.0;
  c->kb[0] = kb_milli / 1000.0;
  return apz_m_decode_float_ap(h, iter_limit, early_stop);
}

int apz_m_float_dec_bit(int h, int t) {
  struct apz_context *c = apz_ctx(h, "apz_m_float_dec_bit");
  need(c->float_done, "apz_m_float_dec_bit", "floating-point decode not run");
  apz_check_range("apz_m_float_dec_bit", "t", t, 0, c->info_bits - 1);
  return c->float_decision[t];
}

/* tables and helpers */

int apz_m_qpp(int x) {
  apz_check_range("apz_m_qpp", "x", x, 0, APZ_CODED_BITS - 1);
  return apz_pi(x);
}

int apz_m_label(int m_log2, int slot) {
  apz_check_range("apz_m_label", "m_log2", m_log2, 4, 7);
  apz_check_range("apz_m_label", "slot", slot, 0, (1 << m_log2) - 1);
  return apz_label_of(m_log2, slot);
}

int apz_m_marker_slot(int m_log2, int j) {
  apz_check_range("apz_m_marker_slot", "m_log2", m_log2, 4, 7);
  apz_check_range("apz_m_marker_slot", "j", j, 0, APZ_MARKER_SYMBOLS - 1);
  return apz_marker_of(m_log2, j);
}

int apz_m_maxstar(int a, int b) {
  return apz_maxstar_fixed(a, b);
}

int apz_m_crc_ok_bits(int h) {
  struct apz_context *c = encoded_ctx(h, "apz_m_crc_ok_bits");
  return apz_crc_check(c->info, c->info_bits);
}

/* sizes, error counts and nominal job settings */

int apz_m_info_bits(int h) {
  return apz_ctx(h, "apz_m_info_bits")->info_bits;
}

int apz_m_symbols(int h) {
  return apz_ctx(h, "apz_m_symbols")->symbols;
}

int apz_m_marker_beats(int h) {
  return apz_ctx(h, "apz_m_marker_beats")->marker_beats;
}

int apz_m_dec_passes(int h) {
  struct apz_context *c = apz_ctx(h, "apz_m_dec_passes");
  need(c->initialized, "apz_m_dec_passes", "decoder not initialized");
  return c->passes;
}

int apz_m_dec_last_crc(int h) {
  struct apz_context *c = apz_ctx(h, "apz_m_dec_last_crc");
  need(c->initialized && c->passes >= 2, "apz_m_dec_last_crc", "no outer pass run");
  return c->crc_pass[c->passes / 2 - 1];
}

int apz_m_dec_bit_errors(int h, int p) {
  struct apz_context *c = pass_ctx(h, p, 0, "apz_m_dec_bit_errors");
  const uint8_t *decision = &c->decision[(p / 2 - 1) * APZ_MAX_INFO_BITS];
  int errors = 0;
  int t;
  need(c->encoded, "apz_m_dec_bit_errors", "frame not encoded since the data last changed");
  for (t = 0; t < c->info_bits; t++) {
    errors += decision[t] != c->info[t];
  }
  return errors;
}

int apz_m_float_crc_ok(int h) {
  struct apz_context *c = apz_ctx(h, "apz_m_float_crc_ok");
  need(c->float_done, "apz_m_float_crc_ok", "floating-point decode not run");
  return c->float_crc;
}

int apz_m_float_bit_errors(int h) {
  struct apz_context *c = apz_ctx(h, "apz_m_float_bit_errors");
  int errors = 0;
  int t;
  need(c->float_done, "apz_m_float_bit_errors", "floating-point decode not run");
  need(c->encoded, "apz_m_float_bit_errors", "frame not encoded since the data last changed");
  for (t = 0; t < c->info_bits; t++) {
    errors += c->float_decision[t] != c->info[t];
  }
  return errors;
}

int apz_m_ch_metric(int h, int k, int slot) {
  struct apz_context *c = apz_ctx(h, "apz_m_ch_metric");
  need(c->initialized, "apz_m_ch_metric", "decoder not initialized");
  apz_check_range("apz_m_ch_metric", "k", k, 0, c->symbols - 1);
  apz_check_range("apz_m_ch_metric", "slot", slot, 0, c->slots - 1);
  return c->metric[k * c->slots + slot];
}

int apz_m_nominal_scale(int ks_milli, int kb_milli) {
  double scale;
  need(ks_milli >= 0 && kb_milli > 0, "apz_m_nominal_scale", "rates out of range");
  scale = floor(8.0 * log(1.0 + (double)ks_milli / kb_milli) + 0.5);
  return scale > 255 ? 255 : (int)scale;
}

int apz_m_nominal_erase(int ks_milli) {
  int erase;
  need(ks_milli >= 0, "apz_m_nominal_erase", "negative rate");
  erase = (ks_milli * 8 + 500) / 1000;
  return erase > 4095 ? 4095 : erase;
}

int apz_m_slot_of_label(int m_log2, int label) {
  apz_check_range("apz_m_slot_of_label", "m_log2", m_log2, 4, 7);
  apz_check_range("apz_m_slot_of_label", "label", label, 0, (1 << m_log2) - 1);
  return apz_slot_of(m_log2, label);
}

/* codewords recorded beat by beat behind the sync, and decoders built from them */

struct apz_capture {
  int beats;
  int given;
  uint64_t data[APZ_APERTURES][APZ_MAX_CAPTURE_BEATS];
  uint16_t erased[APZ_APERTURES][APZ_MAX_CAPTURE_BEATS];
};

static struct apz_capture *captures[APZ_MAX_CAPTURES];

static struct apz_capture *capture_of(int id, const char *func) {
  if (id < 0 || id >= APZ_MAX_CAPTURES || !captures[id]) {
    apz_fail(func, "capture %d is not live", id);
  }
  return captures[id];
}

int apz_m_capture_new(void) {
  int id;
  for (id = 0; id < APZ_MAX_CAPTURES; id++) {
    if (!captures[id]) {
      captures[id] = (struct apz_capture *)allocate(sizeof(struct apz_capture));
      return id;
    }
  }
  apz_fail("apz_m_capture_new", "more than %d live captures", APZ_MAX_CAPTURES);
  return -1;
}

void apz_m_capture_free(int id) {
  capture_of(id, "apz_m_capture_free");
  free(captures[id]);
  captures[id] = NULL;
}

/* aperture 0 opens a beat, the others fill in the beat last opened */
void apz_m_capture_beat_ap(int id, int a, long long data, int erased) {
  struct apz_capture *capture = capture_of(id, "apz_m_capture_beat_ap");
  int beat;
  int other;
  apz_check_range("apz_m_capture_beat_ap", "a", a, 0, APZ_APERTURES - 1);
  if (a == 0) {
    need(capture->beats < APZ_MAX_CAPTURE_BEATS, "apz_m_capture_beat_ap",
         "more beats than a codeword");
    beat = capture->beats++;
    for (other = 1; other < APZ_APERTURES; other++) {
      capture->data[other][beat] = 0;
      capture->erased[other][beat] = 0xFFFF;
    }
    capture->given = 1;
  } else {
    need(capture->beats > 0, "apz_m_capture_beat_ap", "aperture given before aperture 0");
    need(!((capture->given >> a) & 1), "apz_m_capture_beat_ap", "aperture given twice in a beat");
    beat = capture->beats - 1;
    capture->given |= 1 << a;
  }
  capture->data[a][beat] = (uint64_t)data;
  capture->erased[a][beat] = (uint16_t)erased;
}

void apz_m_capture_beat(int id, long long data, int erased) {
  apz_m_capture_beat_ap(id, 0, data, erased);
}

int apz_m_capture_beats(int id) {
  return capture_of(id, "apz_m_capture_beats")->beats;
}

/* the captured beats become the codeword beats of a new context, behind an empty marker */
int apz_m_capture_decoder_ap(int id, int m_log2, int rate23, int nz_max, int llr_w, int sm_w,
                             int n_outer, int win_len, int scale0, int erase0, int scale1,
                             int erase1, int scale2, int erase2, int scale3, int erase3) {
  struct apz_capture *capture = capture_of(id, "apz_m_capture_decoder_ap");
  const int scale[APZ_APERTURES] = {scale0, scale1, scale2, scale3};
  const int erase[APZ_APERTURES] = {erase0, erase1, erase2, erase3};
  struct apz_context *c;
  int h;
  int beat;
  int lane;
  int a;
  h = apz_m_new(m_log2, rate23, nz_max, llr_w, sm_w, n_outer, win_len);
  if (h < 0) {
    return -1;
  }
  c = contexts[h];
  if (capture->beats != c->frame_beats - c->marker_beats) {
    apz_m_free(h);
    return -1;
  }
  for (a = 0; a < APZ_APERTURES; a++) {
    for (beat = 0; beat < capture->beats; beat++) {
      for (lane = 0; lane < APZ_LANES; lane++) {
        size_t at = ((size_t)a * c->frame_beats + c->marker_beats + beat) * APZ_LANES + lane;
        c->rx_count[at] = (uint8_t)((capture->data[a][beat] >> (4 * lane)) & 0xF);
        c->rx_erased[at] = (uint8_t)((capture->erased[a][beat] >> lane) & 1);
      }
    }
    apz_m_set_job_ap(h, a, scale[a], erase[a]);
  }
  c->ap_mask = (1 << APZ_APERTURES) - 1;
  rx_changed(c);
  apz_m_dec_init_ap(h);
  return h;
}

int apz_m_capture_decoder(int id, int m_log2, int rate23, int nz_max, int llr_w, int sm_w,
                          int n_outer, int win_len, int scale, int erase) {
  return apz_m_capture_decoder_ap(id, m_log2, rate23, nz_max, llr_w, sm_w, n_outer, win_len, scale,
                                  erase, 0, 0, 0, 0, 0, 0);
}
