#ifndef APZ_MODEL_INTERNAL_H
#define APZ_MODEL_INTERNAL_H

#include <stddef.h>
#include <stdint.h>

#include "apz_model.h"

#define APZ_CODED_BITS 15120
#define APZ_MAX_SLOTS 128
#define APZ_MAX_M_LOG2 7
#define APZ_MAX_INFO_BITS 10080
#define APZ_MAX_DATA_BYTES 1255
#define APZ_MAX_SYMBOLS 3780
#define APZ_MAX_NZ 8
#define APZ_MAX_ITERATIONS 16
#define APZ_MAX_PASSES (2 * APZ_MAX_ITERATIONS)
#define APZ_MARKER_SYMBOLS 32
#define APZ_MARKER_SKIP 1288
#define APZ_LANES 16
#define APZ_MAX_HANDLES 64
#define APZ_MAX_CAPTURES 8
#define APZ_MAX_CAPTURE_BEATS (APZ_CODED_BITS / 7 * 8)
#define APZ_LUT_SIZE 21
#define APZ_WIN_LEN 32
#define APZ_APERTURES 4
#define APZ_METRIC_MAX 4095
#define APZ_SCALE_MAX 255

struct apz_symbol_stats {
  uint8_t pair_slot[APZ_MAX_NZ];
  uint16_t pair_metric[APZ_MAX_NZ];
  uint8_t span_valid[APZ_APERTURES];
  uint8_t span_first[APZ_APERTURES];
  uint8_t span_last[APZ_APERTURES];
  uint8_t overflow;
};

struct apz_context {
  int in_use;

  /* configuration */
  int m_log2;
  int slots;
  int rate23;
  int nz_max;
  int llr_w;
  int sm_w;
  int n_outer;
  int win_len;

  /* sizes */
  int data_bytes;
  int data_bits;
  int crc_bits_end;
  int info_bits;
  int symbols;
  int beats_per_symbol;
  int marker_beats;
  int frame_beats;

  /* encoder */
  uint8_t data[APZ_MAX_DATA_BYTES];
  uint8_t info[APZ_MAX_INFO_BITS];
  uint8_t coded[APZ_CODED_BITS];
  uint8_t inner[APZ_CODED_BITS];
  uint8_t sym_slot[APZ_MAX_SYMBOLS];
  int encoded;

  /* step to coded-bit map of the outer code, -1 when punctured */
  int16_t step_x0[APZ_MAX_INFO_BITS];
  int16_t step_x1[APZ_MAX_INFO_BITS];

  /*
   * received slot streams, frame_beats x 16 for each aperture, aperture 0
   * first; rates are those of the last channel draw, for the float decoder
   */
  uint8_t *rx_count;
  uint8_t *rx_erased;
  int received;
  int ap_mask;
  double ks[APZ_APERTURES];
  double kb[APZ_APERTURES];

  /* partial statistics */
  struct apz_symbol_stats *stats;
  int compressed;

  /* job of every aperture */
  int scale[APZ_APERTURES];
  int erase[APZ_APERTURES];

  /* fixed-point decoder */
  uint16_t *metric;
  int initialized;
  int passes;
  int8_t *ext;
  uint8_t *decision;
  uint8_t crc_pass[APZ_MAX_ITERATIONS];
  int16_t *inner_alpha;
  int16_t *inner_beta;
  int16_t *outer_alpha;
  int16_t *outer_beta;

  /* floating-point decoder */
  int float_done;
  int float_crc;
  uint8_t float_decision[APZ_MAX_INFO_BITS];
};

/* checks */
void apz_fail(const char *func, const char *fmt, ...)
#ifdef __GNUC__
    __attribute__((noreturn, format(printf, 2, 3)))
#endif
    ;
struct apz_context *apz_ctx(int h, const char *func);
void apz_check_range(const char *func, const char *what, int value, int low, int high);

/* tables */
void apz_tables_init(void);
int apz_label_of(int m_log2, int slot);
int apz_slot_of(int m_log2, int label);
int apz_marker_of(int m_log2, int j);
int apz_pi(int x);
int apz_sat(int value, int width);
uint32_t apz_crc_bits(const uint8_t *bits, int count);
int apz_crc_check(const uint8_t *bits, int info_bits);

extern const int apz_lut_table[APZ_LUT_SIZE];

static inline int apz_maxstar_fixed(int a, int b) {
  int d = a > b ? a - b : b - a;
  return (a > b ? a : b) + (d < APZ_LUT_SIZE ? apz_lut_table[d] : 0);
}

/* adjacent pairs level by level, count a power of two, values overwritten */
static inline int apz_maxstar_tree(int *values, int count) {
  int n;
  int i;
  for (n = count; n > 1; n /= 2) {
    for (i = 0; i < n / 2; i++) {
      values[i] = apz_maxstar_fixed(values[2 * i], values[2 * i + 1]);
    }
  }
  return values[0];
}

/* received slot at beat * 16 + lane; an aperture that is not enabled reads as erased with count 0 */
static inline int apz_rx_at(const struct apz_context *c, int aperture, int index, int *erased) {
  size_t at = (size_t)aperture * (size_t)c->frame_beats * APZ_LANES + (size_t)index;
  if (!((c->ap_mask >> aperture) & 1)) {
    *erased = 1;
    return 0;
  }
  *erased = c->rx_erased[at];
  return c->rx_count[at];
}

/* inner edge tables: slot reached from state s with word U, and parity of U */
int apz_edge_slot(int m_log2, int state, int word);
int apz_parity(int word);

/* prng */
struct apz_prng {
  uint64_t s[4];
};
void apz_prng_seed(struct apz_prng *prng, uint64_t seed);
uint64_t apz_prng_next(struct apz_prng *prng);
double apz_prng_uniform(struct apz_prng *prng);

/* units */
void apz_encode(struct apz_context *c);
int apz_tx_pulse(const struct apz_context *c, int beat, int lane);
void apz_channel_poisson(struct apz_context *c, int aperture, uint64_t seed, double ks, double kb,
                         int burst_ppm, int burst_slots, int dead_slots);
void apz_channel_clean(struct apz_context *c, int pulse);
void apz_compress(struct apz_context *c);
void apz_fixed_init(struct apz_context *c);
void apz_fixed_inner_pass(struct apz_context *c, int p);
void apz_fixed_outer_pass(struct apz_context *c, int p);
int apz_float_decode(struct apz_context *c, int iter_limit, int early_stop);

#endif
