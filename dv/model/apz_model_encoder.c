#include "apz_model_internal.h"

void apz_encode(struct apz_context *c) {
  uint8_t *u = c->info;
  uint32_t crc;
  int t;
  int i;
  int x;
  int k;
  int state;

  /* data, fill, crc and tail */
  for (i = 0; i < c->data_bits; i++) {
    u[i] = (uint8_t)((c->data[i / 8] >> (7 - i % 8)) & 1);
  }
  for (i = c->data_bits; i < c->data_bits + 6; i++) {
    u[i] = 0;
  }
  crc = apz_crc_bits(u, c->data_bits + 6);
  for (i = 0; i < 32; i++) {
    u[c->data_bits + 6 + i] = (uint8_t)((crc >> (31 - i)) & 1);
  }
  u[c->info_bits - 2] = 0;
  u[c->info_bits - 1] = 0;

  /* (5,7) code with puncturing */
  for (t = 0; t < c->info_bits; t++) {
    int u1 = t >= 1 ? u[t - 1] : 0;
    int u2 = t >= 2 ? u[t - 2] : 0;
    int c0 = u[t] ^ u2;
    int c1 = u[t] ^ u1 ^ u2;
    if (c->step_x0[t] >= 0) {
      c->coded[c->step_x0[t]] = (uint8_t)c0;
    }
    c->coded[c->step_x1[t]] = (uint8_t)c1;
  }

  /* interleaver */
  for (x = 0; x < APZ_CODED_BITS; x++) {
    c->inner[apz_pi(x)] = c->coded[x];
  }

  /* accumulator and ppm mapping */
  state = 0;
  for (k = 0; k < c->symbols; k++) {
    int word = 0;
    for (i = 0; i < c->m_log2; i++) {
      word = (word << 1) | c->inner[c->m_log2 * k + i];
    }
    c->sym_slot[k] = (uint8_t)apz_edge_slot(c->m_log2, state, word);
    state ^= apz_parity(word);
  }
  c->encoded = 1;
}

/* 1 when the slot at (beat, lane) of the frame holds the pulse */
int apz_tx_pulse(const struct apz_context *c, int beat, int lane) {
  int symbol = beat / c->beats_per_symbol;
  int slot = (beat % c->beats_per_symbol) * APZ_LANES + lane;
  if (symbol < APZ_MARKER_SYMBOLS) {
    return apz_marker_of(c->m_log2, symbol) == slot;
  }
  return c->sym_slot[symbol - APZ_MARKER_SYMBOLS] == slot;
}
