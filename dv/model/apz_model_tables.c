#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>

#include "apz_model_internal.h"

const int apz_lut_table[APZ_LUT_SIZE] = {6, 5, 5, 4, 4, 3, 3, 3, 3, 2, 2,
                                         2, 2, 1, 1, 1, 1, 1, 1, 1, 1};

static int tables_ready;
static uint8_t label_table[APZ_MAX_M_LOG2 + 1][APZ_MAX_SLOTS];
static uint8_t slot_table[APZ_MAX_M_LOG2 + 1][APZ_MAX_SLOTS];
static uint8_t marker_table[APZ_MAX_M_LOG2 + 1][APZ_MARKER_SYMBOLS];
static uint8_t edge_table[APZ_MAX_M_LOG2 + 1][2][APZ_MAX_SLOTS];
static uint8_t parity_table[APZ_MAX_SLOTS];

void apz_fail(const char *func, const char *fmt, ...) {
  va_list args;
  fprintf(stderr, "apz_model: %s: ", func);
  va_start(args, fmt);
  vfprintf(stderr, fmt, args);
  va_end(args);
  fprintf(stderr, "\n");
  fflush(stderr);
  abort();
}

void apz_check_range(const char *func, const char *what, int value, int low, int high) {
  if (value < low || value > high) {
    apz_fail(func, "%s %d outside %d..%d", what, value, low, high);
  }
}

static int parity_of(int word) {
  int parity = 0;
  while (word) {
    parity ^= word & 1;
    word >>= 1;
  }
  return parity;
}

int apz_parity(int word) {
  return parity_table[word];
}

/* accumulated word A(s, U), u_0 and a_0 are the most significant bits */
static int accumulate(int m_log2, int state, int word) {
  int bit = state;
  int result = 0;
  int i;
  for (i = 0; i < m_log2; i++) {
    bit ^= (word >> (m_log2 - 1 - i)) & 1;
    result = (result << 1) | bit;
  }
  return result;
}

void apz_tables_init(void) {
  int m;
  if (tables_ready) {
    return;
  }
  for (m = 0; m < APZ_MAX_SLOTS; m++) {
    parity_table[m] = (uint8_t)parity_of(m);
  }

  for (m = 4; m <= APZ_MAX_M_LOG2; m++) {
    int slots = 1 << m;
    int mask = slots - 1;
    int i;
    int j;
    int s;
    uint32_t reg = 0x7fff;
    int outputs = APZ_MARKER_SKIP + APZ_MARKER_SYMBOLS * m;
    int n;

    /* anti-gray labels */
    for (i = 0; i < slots / 2; i++) {
      int gray = i ^ (i >> 1);
      label_table[m][2 * i] = (uint8_t)gray;
      label_table[m][2 * i + 1] = (uint8_t)(~gray & mask);
    }
    for (j = 0; j < slots; j++) {
      slot_table[m][label_table[m][j]] = (uint8_t)j;
    }

    /* marker from x^15 + x^14 + 1 */
    for (j = 0; j < APZ_MARKER_SYMBOLS; j++) {
      marker_table[m][j] = 0;
    }
    for (n = 0; n < outputs; n++) {
      int out = (int)(((reg >> 14) ^ (reg >> 13)) & 1);
      reg = ((reg << 1) | (uint32_t)out) & 0x7fff;
      if (n >= APZ_MARKER_SKIP) {
        j = (n - APZ_MARKER_SKIP) / m;
        marker_table[m][j] = (uint8_t)((marker_table[m][j] << 1) | out);
      }
    }

    /* inner edges */
    for (s = 0; s < 2; s++) {
      for (i = 0; i < slots; i++) {
        edge_table[m][s][i] = slot_table[m][accumulate(m, s, i)];
      }
    }
  }
  tables_ready = 1;
}

int apz_label_of(int m_log2, int slot) {
  apz_tables_init();
  return label_table[m_log2][slot];
}

int apz_slot_of(int m_log2, int label) {
  apz_tables_init();
  return slot_table[m_log2][label];
}

int apz_marker_of(int m_log2, int j) {
  apz_tables_init();
  return marker_table[m_log2][j];
}

int apz_edge_slot(int m_log2, int state, int word) {
  return edge_table[m_log2][state][word];
}

int apz_pi(int x) {
  int64_t xx = x;
  return (int)((11 * xx + 210 * xx * xx) % APZ_CODED_BITS);
}

int apz_sat(int value, int width) {
  int limit = (1 << (width - 1)) - 1;
  if (value > limit) {
    return limit;
  }
  if (value < -limit) {
    return -limit;
  }
  return value;
}

uint32_t apz_crc_bits(const uint8_t *bits, int count) {
  uint32_t reg = 0xffffffffu;
  int i;
  for (i = 0; i < count; i++) {
    uint32_t feedback = (reg >> 31) ^ (uint32_t)(bits[i] & 1);
    reg <<= 1;
    if (feedback) {
      reg ^= 0x04c11db7u;
    }
  }
  return reg;
}

/* data, fill and received crc field must leave the register at zero */
int apz_crc_check(const uint8_t *bits, int info_bits) {
  return apz_crc_bits(bits, info_bits - 2) == 0;
}

static uint64_t splitmix64(uint64_t *state) {
  uint64_t z = (*state += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

void apz_prng_seed(struct apz_prng *prng, uint64_t seed) {
  uint64_t state = seed;
  int i;
  for (i = 0; i < 4; i++) {
    prng->s[i] = splitmix64(&state);
  }
}

static uint64_t rotl(uint64_t x, int k) {
  return (x << k) | (x >> (64 - k));
}

/* xoshiro256** */
uint64_t apz_prng_next(struct apz_prng *prng) {
  uint64_t *s = prng->s;
  uint64_t result = rotl(s[1] * 5, 7) * 9;
  uint64_t t = s[1] << 17;
  s[2] ^= s[0];
  s[3] ^= s[1];
  s[1] ^= s[2];
  s[0] ^= s[3];
  s[2] ^= t;
  s[3] = rotl(s[3], 45);
  return result;
}

double apz_prng_uniform(struct apz_prng *prng) {
  return (double)(apz_prng_next(prng) >> 11) * (1.0 / 9007199254740992.0);
}
