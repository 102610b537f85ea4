#include <math.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

#include "apz_model_internal.h"

static int passed;
static int failed;

static void check(int ok, const char *fmt, ...) {
  va_list args;
  if (ok) {
    passed++;
    return;
  }
  failed++;
  printf("FAIL ");
  va_start(args, fmt);
  vprintf(fmt, args);
  va_end(args);
  printf("\n");
}

static int popcount(int value) {
  int count = 0;
  while (value) {
    count += value & 1;
    value >>= 1;
  }
  return count;
}

static double seconds(void) {
  return (double)clock() / CLOCKS_PER_SEC;
}

/* tables */

static void test_labels(void) {
  static const int labels16[16] = {0, 15, 1, 14, 3, 12, 2, 13, 6, 9, 7, 8, 5, 10, 4, 11};
  int m;
  int j;

  for (j = 0; j < 16; j++) {
    check(apz_m_label(4, j) == labels16[j], "label M=16 slot %d", j);
  }
  for (m = 4; m <= 7; m++) {
    int slots = 1 << m;
    int seen[APZ_MAX_SLOTS] = {0};
    int unique = 1;
    int close = 1;
    int inverse = 1;
    for (j = 0; j < slots; j++) {
      int label = apz_m_label(m, j);
      if (label < 0 || label >= slots || seen[label]) {
        unique = 0;
      } else {
        seen[label] = 1;
      }
      if (apz_m_slot_of_label(m, label) != j) {
        inverse = 0;
      }
      if (j + 1 < slots && popcount(label ^ apz_m_label(m, j + 1)) < m - 1) {
        close = 0;
      }
      if (j % 2 == 0 && popcount(label ^ apz_m_label(m, j + 1)) != m) {
        close = 0;
      }
    }
    check(unique, "anti-gray bijection m=%d", m);
    check(inverse, "anti-gray inverse m=%d", m);
    check(close, "anti-gray distances m=%d", m);
  }
}

static void test_marker(void) {
  static const int table[4][32] = {
      {9, 8, 0, 15, 5, 0, 2, 3, 14, 0, 12, 8, 4, 2, 11, 1,
       8, 15, 10, 5, 2, 1, 13, 14, 12, 4, 12, 6, 9, 10, 9, 7},
      {19, 0, 7, 21, 0, 8, 31, 0, 25, 1, 1, 11, 3, 3, 29, 5,
       4, 7, 15, 12, 9, 17, 20, 26, 18, 29, 15, 23, 7, 16, 25, 8},
      {38, 0, 61, 16, 8, 62, 3, 8, 16, 43, 6, 15, 41, 18, 7, 30,
       49, 12, 26, 26, 37, 53, 61, 51, 48, 50, 34, 10, 60, 51, 56, 42},
      {76, 3, 106, 2, 31, 3, 16, 66, 88, 99, 116, 82, 14, 123, 9, 70,
       77, 37, 107, 119, 30, 12, 81, 10, 121, 79, 69, 40, 39, 124, 52, 2}};
  int m;
  int j;
  for (m = 4; m <= 7; m++) {
    int equal = 1;
    for (j = 0; j < 32; j++) {
      if (apz_m_marker_slot(m, j) != table[m - 4][j]) {
        equal = 0;
        printf("marker m=%d j=%d model %d table %d\n", m, j, apz_m_marker_slot(m, j),
               table[m - 4][j]);
      }
    }
    check(equal, "marker table m=%d", m);
  }
}

static void test_lut(void) {
  static const int table[21] = {6, 5, 5, 4, 4, 3, 3, 3, 3, 2, 2, 2, 2, 1, 1, 1, 1, 1, 1, 1, 1};
  int d;
  int a;
  int ok = 1;
  for (d = 0; d < 21; d++) {
    int formula = (int)floor(8.0 * log(1.0 + exp(-d / 8.0)) + 0.5);
    check(apz_m_maxstar(0, -d) == table[d], "lut entry %d", d);
    check(formula == table[d], "lut entry %d against the formula", d);
  }
  for (d = 21; d < 64; d++) {
    if (apz_m_maxstar(5, 5 - d) != 5) {
      ok = 0;
    }
  }
  check(ok, "lut zero from 21");
  ok = 1;
  for (a = -300; a <= 300; a += 7) {
    for (d = -40; d <= 40; d++) {
      int b = a + d;
      int expect = (a > b ? a : b) + (abs(d) < 21 ? table[abs(d)] : 0);
      if (apz_m_maxstar(a, b) != expect || apz_m_maxstar(b, a) != expect) {
        ok = 0;
      }
    }
  }
  check(ok, "maxstar over a grid");
}

static void test_qpp(void) {
  static uint8_t seen[APZ_CODED_BITS];
  int unique = 1;
  int residue = 1;
  int incremental = 1;
  int value = 0;
  int step = 11 + 210;
  int x;
  memset(seen, 0, sizeof(seen));
  for (x = 0; x < APZ_CODED_BITS; x++) {
    int y = apz_m_qpp(x);
    if (y < 0 || y >= APZ_CODED_BITS || seen[y]) {
      unique = 0;
    } else {
      seen[y] = 1;
    }
    if (y % 4 != x % 4 || y % 16 != apz_m_qpp(x % 16) % 16 || y % 48 != apz_m_qpp(x % 48) % 48) {
      residue = 0;
    }
    if (y != value) {
      incremental = 0;
    }
    value = (value + step) % APZ_CODED_BITS;
    step = (step + 420) % APZ_CODED_BITS;
  }
  check(unique, "qpp bijection");
  check(residue, "qpp residues mod 4, 16 and 48");
  check(incremental, "qpp incremental form");
}

/* crc by the bytewise table method, independent of the model */
static uint32_t crc_table[256];

static void crc_table_init(void) {
  uint32_t i;
  for (i = 0; i < 256; i++) {
    uint32_t reg = i << 24;
    int k;
    for (k = 0; k < 8; k++) {
      reg = (reg & 0x80000000u) ? (reg << 1) ^ 0x04c11db7u : reg << 1;
    }
    crc_table[i] = reg;
  }
}

static uint32_t crc_bytes(uint32_t reg, const uint8_t *bytes, int count) {
  int i;
  for (i = 0; i < count; i++) {
    reg = (reg << 8) ^ crc_table[((reg >> 24) ^ bytes[i]) & 0xff];
  }
  return reg;
}

static void test_crc(void) {
  const char *text = "123456789";
  uint8_t bits[72];
  uint8_t message[4] = {0, 0, 0, 0};
  uint8_t zero_bits[32];
  int i;
  int h;
  uint32_t reg;
  uint32_t sent;
  int t;

  crc_table_init();
  for (i = 0; i < 72; i++) {
    bits[i] = (uint8_t)((text[i / 8] >> (7 - i % 8)) & 1);
  }
  check(crc_bytes(0xffffffffu, (const uint8_t *)text, 9) == 0x0376e6e7u,
        "bytewise crc check value");
  check(apz_crc_bits(bits, 72) == 0x0376e6e7u, "model crc of 123456789");
  memset(zero_bits, 0, sizeof(zero_bits));
  check(apz_crc_bits(zero_bits, 32) == crc_bytes(0xffffffffu, message, 4),
        "model crc of 32 zero bits");

  /* crc field of a frame: bytes, then six fill bits one at a time */
  h = apz_m_new(4, 0, 4, 6, 8, 8, 32);
  apz_m_data_random(h, 77);
  apz_m_encode(h);
  {
    uint8_t data[APZ_MAX_DATA_BYTES];
    int bytes = apz_m_data_bytes(h);
    for (i = 0; i < bytes; i++) {
      data[i] = (uint8_t)apz_m_data_byte(h, i);
    }
    reg = crc_bytes(0xffffffffu, data, bytes);
    for (i = 0; i < 6; i++) {
      reg = (reg & 0x80000000u) ? (reg << 1) ^ 0x04c11db7u : reg << 1;
    }
    sent = 0;
    for (t = 8 * bytes + 6; t < 8 * bytes + 38; t++) {
      sent = (sent << 1) | (uint32_t)apz_m_info_bit(h, t);
    }
    check(sent == reg, "frame crc field %08x against %08x", sent, reg);
  }
  check(apz_m_crc_ok_bits(h) == 1, "frame crc passes");
  {
    struct apz_context *c = apz_ctx(h, "selftest");
    uint8_t zeros[APZ_MAX_INFO_BITS];
    memset(zeros, 0, sizeof(zeros));
    check(!apz_crc_check(zeros, c->info_bits), "all-zero decisions fail the crc");
    c->info[100] ^= 1;
    check(!apz_crc_check(c->info, c->info_bits), "one flipped bit fails the crc");
    c->info[100] ^= 1;
  }
  apz_m_free(h);
}

/* encoder checked in the receive direction */
static void test_encoder(int m_log2, int rate23) {
  static const int periods[4] = {3812, 6112, 10208, 17536};
  int h = apz_m_new(m_log2, rate23, 4, 6, 8, 8, 32);
  int bytes = apz_m_data_bytes(h);
  int steps = apz_m_info_bits(h);
  int slots = 1 << m_log2;
  int symbols = APZ_CODED_BITS / m_log2;
  int ok;
  int t;
  int x;
  int k;
  int i;
  int state;
  int beat;
  int x_next;

  check(bytes == (rate23 ? 1255 : 940), "data bytes");
  check(steps == (rate23 ? 10080 : 7560), "trellis steps");
  check(apz_m_frame_beats(h) == periods[m_log2 - 4], "frame period M=%d", slots);
  apz_m_data_random(h, 1000 + m_log2 * 2 + rate23);
  apz_m_encode(h);

  ok = 1;
  for (t = 0; t < steps; t++) {
    int expect = 0;
    if (t < 8 * bytes) {
      expect = (apz_m_data_byte(h, t / 8) >> (7 - t % 8)) & 1;
    } else if (t < 8 * bytes + 6 || t >= steps - 2) {
      expect = 0;
    } else {
      continue;
    }
    if (apz_m_info_bit(h, t) != expect) {
      ok = 0;
    }
  }
  check(ok, "info bits M=%d rate23=%d", slots, rate23);

  /* generator taps 101 and 111 on u_t, u_(t-1), u_(t-2) */
  ok = 1;
  x_next = 0;
  for (t = 0; t < steps; t++) {
    int window[3];
    int c0;
    int c1;
    for (i = 0; i < 3; i++) {
      window[i] = t - i >= 0 ? apz_m_info_bit(h, t - i) : 0;
    }
    c0 = window[0] ^ window[2];
    c1 = window[0] ^ window[1] ^ window[2];
    if (!rate23 || t % 2 == 0) {
      ok &= apz_m_coded_bit(h, x_next++) == c0;
    }
    ok &= apz_m_coded_bit(h, x_next++) == c1;
  }
  ok &= x_next == APZ_CODED_BITS;
  check(ok, "coded bits M=%d rate23=%d", slots, rate23);

  ok = 1;
  for (x = 0; x < APZ_CODED_BITS; x++) {
    ok &= apz_m_inner_bit(h, apz_m_qpp(x)) == apz_m_coded_bit(h, x);
  }
  check(ok, "interleaved bits M=%d rate23=%d", slots, rate23);

  /* recover the inner bits from the pulse labels */
  ok = 1;
  state = 0;
  for (k = 0; k < symbols; k++) {
    int label = apz_m_label(m_log2, apz_m_sym_slot(h, k));
    int previous = state;
    for (i = 0; i < m_log2; i++) {
      int a = (label >> (m_log2 - 1 - i)) & 1;
      ok &= apz_m_inner_bit(h, m_log2 * k + i) == (a ^ previous);
      previous = a;
    }
    state = label & 1;
  }
  check(ok, "pulse labels M=%d rate23=%d", slots, rate23);

  /* one pulse per symbol in the slot stream */
  ok = 1;
  for (beat = 0; beat < apz_m_frame_beats(h); beat += slots / 16) {
    int symbol = beat / (slots / 16);
    int pulses = 0;
    int where = -1;
    int j;
    for (j = 0; j < slots; j++) {
      if (apz_m_tx_count(h, beat + j / 16, j % 16, 3) == 3) {
        pulses++;
        where = j;
      }
    }
    ok &= pulses == 1;
    if (symbol < 32) {
      ok &= where == apz_m_marker_slot(m_log2, symbol);
    } else {
      ok &= where == apz_m_sym_slot(h, symbol - 32);
    }
  }
  check(ok, "slot stream M=%d rate23=%d", slots, rate23);
  apz_m_free(h);
}

/* partial statistics */

static int cs_matches(int h, int k, const int *slot, const int *metric, int pairs, int overflow,
                      int span_valid, int first, int last) {
  struct apz_context *c = apz_ctx(h, "selftest");
  int n;
  int ok = 1;
  for (n = 0; n < c->nz_max; n++) {
    int expect_slot = n < pairs ? slot[n] : 0;
    int expect_metric = n < pairs ? metric[n] : 0;
    ok &= apz_m_cs_pair_slot(h, k, n) == expect_slot;
    ok &= apz_m_cs_pair_metric(h, k, n) == expect_metric;
  }
  ok &= apz_m_cs_overflow(h, k) == overflow;
  ok &= apz_m_cs_span_valid(h, k) == span_valid;
  ok &= apz_m_cs_span_first(h, k) == first;
  ok &= apz_m_cs_span_last(h, k) == last;
  return ok;
}

static void set_symbol_ap(int h, int a, int k, const int *counts, const int *erased) {
  struct apz_context *c = apz_ctx(h, "selftest");
  int j;
  for (j = 0; j < c->slots; j++) {
    apz_m_set_rx_ap(h, a, c->marker_beats + k * c->beats_per_symbol + j / 16, j % 16, counts[j],
                    erased ? erased[j] : 0);
  }
}

static void set_symbol(int h, int k, const int *counts, const int *erased) {
  set_symbol_ap(h, 0, k, counts, erased);
}

static int scaled(const int *counts, int *metric, int n, int scale) {
  int i;
  for (i = 0; i < n; i++) {
    metric[i] = counts[i] * scale;
  }
  return n;
}

/* the rules of partial statistics and slot metric, written out slot by slot */
struct reference_symbol {
  int fired;
  int slot[APZ_MAX_SLOTS];
  int metric[APZ_MAX_SLOTS];
  int valid[APZ_APERTURES];
  int first[APZ_APERTURES];
  int last[APZ_APERTURES];
  int ch[APZ_MAX_SLOTS];
};

static void reference_symbol(int h, int k, struct reference_symbol *r) {
  struct apz_context *c = apz_ctx(h, "selftest");
  int j;
  int a;
  int x;
  int y;
  int n;
  memset(r, 0, sizeof(*r));
  for (j = 0; j < c->slots; j++) {
    int beat = c->marker_beats + k * c->beats_per_symbol + j / 16;
    int sum = 0;
    int any = 0;
    for (a = 0; a < APZ_APERTURES; a++) {
      int count = apz_m_rx_count_ap(h, a, beat, j % 16);
      if (apz_m_rx_erased_ap(h, a, beat, j % 16)) {
        if (!r->valid[a]) {
          r->first[a] = j;
        }
        r->valid[a] = 1;
        r->last[a] = j;
      } else if (count > 0) {
        any = 1;
        sum += count * apz_m_job_scale_ap(h, a);
      }
    }
    if (any) {
      r->slot[r->fired] = j;
      r->metric[r->fired] = sum > 4095 ? 4095 : sum;
      r->fired++;
    }
  }
  for (x = 0; x < r->fired; x++) {
    for (y = x + 1; y < r->fired; y++) {
      if (r->metric[y] > r->metric[x] || (r->metric[y] == r->metric[x] && r->slot[y] < r->slot[x])) {
        int swap_slot = r->slot[x];
        int swap_metric = r->metric[x];
        r->slot[x] = r->slot[y];
        r->metric[x] = r->metric[y];
        r->slot[y] = swap_slot;
        r->metric[y] = swap_metric;
      }
    }
  }
  for (a = 0; a < APZ_APERTURES; a++) {
    if (r->valid[a] && r->first[a] == 0 && r->last[a] == c->slots - 1) {
      r->valid[a] = 0;
      r->first[a] = 0;
      r->last[a] = 0;
    }
  }
  for (j = 0; j < c->slots; j++) {
    int sum = 0;
    for (n = 0; n < r->fired && n < c->nz_max; n++) {
      if (r->slot[n] == j) {
        sum = r->metric[n];
      }
    }
    for (a = 0; a < APZ_APERTURES; a++) {
      if (r->valid[a] && r->first[a] <= j && j <= r->last[a]) {
        sum += apz_m_job_erase_ap(h, a);
      }
    }
    r->ch[j] = sum > 4095 ? 4095 : sum;
  }
}

/* pairs, spans and overflow, and the slot metrics once the decoder is initialized */
static int reference_check(int h, int k, int with_metric) {
  struct apz_context *c = apz_ctx(h, "selftest");
  struct reference_symbol r;
  int ok = 1;
  int n;
  int a;
  int j;
  reference_symbol(h, k, &r);
  for (n = 0; n < c->nz_max; n++) {
    ok &= apz_m_cs_pair_slot(h, k, n) == (n < r.fired ? r.slot[n] : 0);
    ok &= apz_m_cs_pair_metric(h, k, n) == (n < r.fired ? r.metric[n] : 0);
  }
  ok &= apz_m_cs_overflow(h, k) == (r.fired > c->nz_max);
  for (a = 0; a < APZ_APERTURES; a++) {
    ok &= apz_m_cs_span_valid_ap(h, k, a) == r.valid[a];
    ok &= apz_m_cs_span_first_ap(h, k, a) == r.first[a];
    ok &= apz_m_cs_span_last_ap(h, k, a) == r.last[a];
  }
  for (j = 0; with_metric && j < c->slots; j++) {
    ok &= apz_m_ch_metric(h, k, j) == r.ch[j];
  }
  return ok;
}

static void test_pstat(void) {
  int h = apz_m_new(4, 0, 4, 6, 8, 8, 32);
  int counts[16];
  int erased[16];
  int config;

  apz_m_data_random(h, 5);
  apz_m_encode(h);
  apz_m_channel_clean(h, 1);
  apz_m_set_job_ap(h, 0, 33, 24);

  /* ties to the lower slot, overflow */
  memset(counts, 0, sizeof(counts));
  counts[3] = 2;
  counts[7] = 5;
  counts[1] = 2;
  counts[12] = 2;
  counts[9] = 1;
  set_symbol(h, 0, counts, NULL);
  /* four nonzero slots, no overflow */
  counts[9] = 0;
  set_symbol(h, 1, counts, NULL);
  /* erased slots take no pair and cause no overflow */
  memset(counts, 0, sizeof(counts));
  memset(erased, 0, sizeof(erased));
  counts[0] = 15;
  counts[4] = 9;
  counts[5] = 9;
  counts[6] = 9;
  counts[15] = 1;
  counts[14] = 1;
  counts[13] = 1;
  counts[12] = 1;
  erased[4] = erased[5] = erased[6] = 1;
  set_symbol(h, 2, counts, erased);
  /* two bursts give one span */
  memset(counts, 0, sizeof(counts));
  memset(erased, 0, sizeof(erased));
  erased[2] = erased[3] = erased[10] = erased[11] = 1;
  counts[7] = 4;
  set_symbol(h, 3, counts, erased);
  /* nothing */
  memset(counts, 0, sizeof(counts));
  set_symbol(h, 4, counts, NULL);
  apz_m_compress(h);

  {
    int slot0[4] = {7, 1, 3, 12};
    int count0[4] = {5, 2, 2, 2};
    int slot2[4] = {0, 12, 13, 14};
    int count2[4] = {15, 1, 1, 1};
    int slot3[1] = {7};
    int count3[1] = {4};
    int metric[4];
    check(cs_matches(h, 0, slot0, metric, scaled(count0, metric, 4, 33), 1, 0, 0, 0),
          "pstat ties and overflow");
    check(cs_matches(h, 1, slot0, metric, scaled(count0, metric, 4, 33), 0, 0, 0, 0),
          "pstat four pairs");
    check(cs_matches(h, 2, slot2, metric, scaled(count2, metric, 4, 33), 1, 1, 4, 6),
          "pstat erasures");
    check(cs_matches(h, 3, slot3, metric, scaled(count3, metric, 1, 33), 0, 1, 2, 11),
          "pstat two bursts");
    check(cs_matches(h, 4, slot3, metric, 0, 0, 0, 0, 0), "pstat empty symbol");
    check(apz_m_cs_ovf_count(h) == 2, "pstat overflow count");
  }

  /* slot metrics; a fired slot between two bursts keeps its pair metric */
  apz_m_dec_init(h, 33, 24);
  check(apz_m_ch_metric(h, 0, 7) == 5 * 33 && apz_m_ch_metric(h, 0, 9) == 0 &&
            apz_m_ch_metric(h, 0, 12) == 2 * 33,
        "metrics of stored pairs");
  check(apz_m_ch_metric(h, 3, 7) == 4 * 33 + 24 && apz_m_ch_metric(h, 3, 2) == 24 &&
            apz_m_ch_metric(h, 3, 5) == 24 && apz_m_ch_metric(h, 3, 11) == 24 &&
            apz_m_ch_metric(h, 3, 12) == 0 && apz_m_ch_metric(h, 3, 1) == 0,
        "metrics of an erasure span");
  apz_m_free(h);

  /* random symbols of one to four apertures against the rules written out */
  for (config = 0; config < 8; config++) {
    int m_log2 = 4 + config % 4;
    int nz_max = 2 + config > 8 ? 8 : 2 + config;
    int mask = config == 0 ? 1 : (config * 5) % 15 + 1;
    int g = apz_m_new(m_log2, config % 2, nz_max, 6, 8, 8, 32);
    int k;
    int a;
    int ok = 1;
    apz_m_data_random(g, config);
    apz_m_encode(g);
    apz_m_ap_enable(g, mask);
    for (a = 0; a < APZ_APERTURES; a++) {
      apz_m_channel_ap(g, a, 300 + config, 6000 - 1000 * a, 400 / (1 << (m_log2 - 4)),
                       20000, 5 + 7 * config, a == 2 ? 0 : 3 + 9 * a);
      apz_m_set_job_ap(g, a, config == 7 ? 255 : 40 + 60 * a, 16 * a + config * 400);
    }
    apz_m_dec_init_ap(g);
    for (k = 0; k < apz_m_symbols(g); k++) {
      ok &= reference_check(g, k, 1);
    }
    check(ok, "pstat and slot metric against the rules M=%d nz_max=%d apertures %x",
          1 << m_log2, nz_max, mask);
    apz_m_free(g);
  }
}

/*
 * The example of the specification (Two bursts in one aperture), with a count
 * under an erasure of aperture 0 that must not count.
 */
static void test_worked_example(void) {
  static const int expect_ch[16] = {24, 24, 0, 24, 40, 40, 56, 40, 40, 40, 40, 96, 40, 40, 40, 40};
  int h = apz_m_new(4, 0, 4, 7, 8, 8, 32);
  int counts[16];
  int erased[16];
  int slot[4] = {11, 3, 6};
  int metric[4] = {56, 24, 16};
  int ok = 1;
  int k;
  int j;
  int a;

  apz_m_data_random(h, 9);
  apz_m_encode(h);
  apz_m_channel_clean(h, 0);
  apz_m_ap_enable(h, 3);
  apz_m_set_job_ap(h, 0, 24, 40);
  apz_m_set_job_ap(h, 1, 16, 24);
  for (k = 0; k < 2; k++) {
    memset(counts, 0, sizeof(counts));
    memset(erased, 0, sizeof(erased));
    counts[3] = counts[11] = 1;
    for (j = 4; j <= 8; j++) erased[j] = 1;
    for (j = 12; j <= 15; j++) erased[j] = 1;
    if (k == 1) counts[6] = 7;
    set_symbol_ap(h, 0, k, counts, erased);
    memset(counts, 0, sizeof(counts));
    memset(erased, 0, sizeof(erased));
    counts[6] = 1;
    counts[11] = 2;
    erased[0] = erased[1] = 1;
    set_symbol_ap(h, 1, k, counts, erased);
  }
  apz_m_dec_init_ap(h);
  for (k = 0; k < 2; k++) {
    ok = cs_matches(h, k, slot, metric, 3, 0, 1, 4, 15);
    ok &= apz_m_cs_span_valid_ap(h, k, 1) == 1 && apz_m_cs_span_first_ap(h, k, 1) == 0 &&
          apz_m_cs_span_last_ap(h, k, 1) == 1;
    for (a = 2; a < 4; a++) {
      ok &= apz_m_cs_span_valid_ap(h, k, a) == 0 && apz_m_cs_span_first_ap(h, k, a) == 0 &&
            apz_m_cs_span_last_ap(h, k, a) == 0;
    }
    check(ok, "worked example pairs and spans%s", k ? ", count under an erasure" : "");
    ok = 1;
    for (j = 0; j < 16; j++) {
      ok &= apz_m_ch_metric(h, k, j) == expect_ch[j];
    }
    check(ok, "worked example slot metrics%s", k ? ", count under an erasure" : "");
  }
  apz_m_free(h);
}

/* release 1.0: pairs by count, and a span that overrides the counts inside it */
static void release_metric(int h, int k, int scale, int erase, int *ch, int *runs, int *whole) {
  struct apz_context *c = apz_ctx(h, "selftest");
  int slot[APZ_MAX_SLOTS];
  int count[APZ_MAX_SLOTS];
  int found = 0;
  int first = -1;
  int last = -1;
  int previous = 0;
  int j;
  int x;
  int y;
  *runs = 0;
  for (j = 0; j < c->slots; j++) {
    int beat = c->marker_beats + k * c->beats_per_symbol + j / 16;
    int is_erased = apz_m_rx_erased(h, beat, j % 16);
    int value = apz_m_rx_count(h, beat, j % 16);
    ch[j] = 0;
    if (is_erased) {
      if (first < 0) first = j;
      last = j;
      *runs += !previous;
    } else if (value) {
      slot[found] = j;
      count[found] = value;
      found++;
    }
    previous = is_erased;
  }
  for (x = 0; x < found; x++) {
    for (y = x + 1; y < found; y++) {
      if (count[y] > count[x] || (count[y] == count[x] && slot[y] < slot[x])) {
        int swap_slot = slot[x];
        int swap_count = count[x];
        slot[x] = slot[y];
        count[x] = count[y];
        slot[y] = swap_slot;
        count[y] = swap_count;
      }
    }
  }
  for (x = 0; x < found && x < c->nz_max; x++) {
    ch[slot[x]] = count[x] * scale;
  }
  for (j = first; first >= 0 && j <= last; j++) {
    ch[j] = erase;
  }
  *whole = first == 0 && last == c->slots - 1;
}

/*
 * One aperture at nominal settings gives the release 1.0 metric, except where
 * the aperture has two runs of erasures in a symbol (the new metric then adds
 * the pair metric inside the span) or a span over the whole symbol (dropped).
 */
static void test_release_metric(void) {
  int m_log2;
  for (m_log2 = 4; m_log2 <= 7; m_log2++) {
    int h = apz_m_new(m_log2, 0, 4, 7, 8, 8, 32);
    int ks = 2000;
    int kb = 80 >> (m_log2 - 4);
    int scale = apz_m_nominal_scale(ks, kb);
    int erase = apz_m_nominal_erase(ks);
    int classes[3] = {0, 0, 0};
    int ok[3] = {1, 1, 1};
    int k;
    apz_m_data_random(h, 40 + m_log2);
    apz_m_encode(h);
    apz_m_channel(h, 50 + m_log2, ks, kb, 150000, 3 << (m_log2 - 4));
    apz_m_dec_init(h, scale, erase);
    for (k = 0; k < apz_m_symbols(h); k++) {
      int old[APZ_MAX_SLOTS];
      int runs;
      int whole;
      int j;
      release_metric(h, k, scale, erase, old, &runs, &whole);
      if (whole) {
        /* span dropped: only the pairs remain */
        struct reference_symbol r;
        reference_symbol(h, k, &r);
        classes[2]++;
        for (j = 0; j < (1 << m_log2); j++) {
          ok[2] &= apz_m_ch_metric(h, k, j) == r.ch[j] && old[j] == erase;
          ok[2] &= runs > 1 || apz_m_ch_metric(h, k, j) == 0;
        }
      } else if (runs > 1) {
        int first = apz_m_cs_span_first(h, k);
        int last = apz_m_cs_span_last(h, k);
        classes[1]++;
        for (j = 0; j < (1 << m_log2); j++) {
          int inside = first <= j && j <= last;
          int pair = 0;
          int n;
          for (n = 0; n < 4; n++) {
            if (apz_m_cs_pair_slot(h, k, n) == j) pair = apz_m_cs_pair_metric(h, k, n);
          }
          ok[1] &= apz_m_ch_metric(h, k, j) == (inside ? old[j] + pair : old[j]);
        }
      } else {
        classes[0]++;
        for (j = 0; j < (1 << m_log2); j++) {
          ok[0] &= apz_m_ch_metric(h, k, j) == old[j];
        }
      }
    }
    check(ok[0] && classes[0] > 0, "release metric, at most one run M=%d (%d symbols)",
          1 << m_log2, classes[0]);
    check(ok[1] && classes[1] > 0, "release metric, two runs M=%d (%d symbols)", 1 << m_log2,
          classes[1]);
    check(ok[2] && (m_log2 > 4 || classes[2] > 0), "release metric, whole symbol M=%d (%d symbols)",
          1 << m_log2, classes[2]);
    apz_m_free(h);
  }
}

/*
 * A dropped whole-symbol span decodes exactly as the span kept, which adds
 * E_a to every slot of the symbol.
 */
static void test_whole_symbol_spans(void) {
  static char dropped[APZ_CODED_BITS];
  static char kept[APZ_CODED_BITS];
  int h = apz_m_new(4, 0, 4, 7, 8, 8, 32);
  int g = apz_m_new(4, 0, 4, 7, 8, 8, 32);
  int counts[16];
  int erased[16];
  int whole = 0;
  int same = 1;
  int k;
  int j;
  int p;
  int a;

  /* a fully erased symbol, and two runs at the ends with a fired slot between */
  apz_m_data_random(h, 61);
  apz_m_encode(h);
  memset(counts, 0, sizeof(counts));
  memset(erased, 0, sizeof(erased));
  for (j = 0; j < 16; j++) erased[j] = j < 3 || j > 12;
  counts[7] = 3;
  apz_m_ap_enable(h, 3);
  for (a = 0; a < 2; a++) {
    apz_m_channel_ap(h, a, 62, 1500 - 500 * a, 20, 0, 0, 0);
    apz_m_set_job_ap(h, a, apz_m_nominal_scale(1500 - 500 * a, 20),
                     apz_m_nominal_erase(1500 - 500 * a));
  }
  for (k = 0; k < 200; k += 7) {
    int all[16];
    for (j = 0; j < 16; j++) all[j] = 1;
    set_symbol_ap(h, k % 2, k, counts, k % 3 ? all : erased);
  }
  apz_m_dec_init_ap(h);
  for (k = 0; k < 200; k += 7) {
    for (a = 0; a < 2; a++) {
      whole += apz_m_cs_span_valid_ap(h, k, a) == 0 && apz_m_cs_span_first_ap(h, k, a) == 0 &&
               apz_m_cs_span_last_ap(h, k, a) == 0 && apz_m_ch_metric(h, k, 0) < 4095 - 200;
    }
  }
  check(whole == 2 * 29, "whole-symbol spans dropped (%d of %d)", whole, 2 * 29);

  /* the same stream with the spans added back into the metrics */
  apz_m_data_random(g, 61);
  apz_m_encode(g);
  apz_m_ap_enable(g, 3);
  for (a = 0; a < 2; a++) {
    apz_m_channel_ap(g, a, 62, 1500 - 500 * a, 20, 0, 0, 0);
    apz_m_set_job_ap(g, a, apz_m_job_scale_ap(h, a), apz_m_job_erase_ap(h, a));
  }
  for (k = 0; k < 200; k += 7) {
    int all[16];
    for (j = 0; j < 16; j++) all[j] = 1;
    set_symbol_ap(g, k % 2, k, counts, k % 3 ? all : erased);
  }
  apz_m_dec_init_ap(g);
  {
    struct apz_context *c = apz_ctx(g, "selftest");
    for (k = 0; k < 200; k += 7) {
      for (j = 0; j < 16; j++) {
        c->metric[k * 16 + j] = (uint16_t)(c->metric[k * 16 + j] + apz_m_job_erase_ap(g, k % 2));
      }
    }
  }
  for (p = 1; p <= 8; p++) {
    apz_m_ext_pass(h, p, dropped);
    apz_m_ext_pass(g, p, kept);
    same &= memcmp(dropped, kept, APZ_CODED_BITS) == 0;
  }
  for (p = 2; p <= 8; p += 2) {
    int t;
    for (t = 0; t < apz_m_info_bits(h); t++) {
      same &= apz_m_dec_bit(h, p, t) == apz_m_dec_bit(g, p, t);
    }
  }
  check(same, "whole-symbol span dropped or kept decodes alike");
  apz_m_free(h);
  apz_m_free(g);
}

/* pair metric and slot metric saturate at 4095, ties to the lower slot */
static void test_saturation(void) {
  int h = apz_m_new(5, 0, 3, 7, 8, 8, 32);
  int counts[32];
  int erased[32];
  int slot[3] = {2, 9, 20};
  int metric[3] = {4095, 4095, 4095};
  int a;
  int j;

  apz_m_data_random(h, 3);
  apz_m_encode(h);
  apz_m_channel_clean(h, 0);
  apz_m_ap_enable(h, 15);
  for (a = 0; a < 4; a++) {
    memset(counts, 0, sizeof(counts));
    memset(erased, 0, sizeof(erased));
    counts[2] = counts[9] = 15;
    counts[20] = a < 2 ? 15 : 0;
    counts[25] = a == 3 ? 15 : 0;
    counts[30] = 1;
    erased[30] = a == 0;
    for (j = 10; j <= 28; j++) erased[j] |= a == 2;
    erased[31] = 1;
    set_symbol_ap(h, a, 0, counts, erased);
    apz_m_set_job_ap(h, a, 255, 4095);
  }
  apz_m_dec_init_ap(h);
  check(cs_matches(h, 0, slot, metric, 3, 1, 1, 30, 31), "saturated pair metrics, ties to the lower slot");
  check(apz_m_cs_span_first_ap(h, 0, 2) == 10 && apz_m_cs_span_last_ap(h, 0, 2) == 31 &&
            apz_m_cs_span_first_ap(h, 0, 3) == 31 && apz_m_cs_span_last_ap(h, 0, 3) == 31,
        "spans of a saturated symbol");
  check(apz_m_ch_metric(h, 0, 20) == 4095 && apz_m_ch_metric(h, 0, 25) == 4095 &&
            apz_m_ch_metric(h, 0, 31) == 4095 && apz_m_ch_metric(h, 0, 30) == 4095 &&
            apz_m_ch_metric(h, 0, 29) == 4095 && apz_m_ch_metric(h, 0, 0) == 0 &&
            apz_m_ch_metric(h, 0, 9) == 4095,
        "saturated slot metrics");
  check(reference_check(h, 0, 1), "saturated symbol against the rules");
  apz_m_free(h);
}

/* decoding */

struct decode_case {
  int m_log2;
  int rate23;
  int nz_max;
  int llr_w;
  int n_outer;
  int ks_milli;
  int kb_milli;
  int burst_ppm;
  int burst_slots;
};

static int memory_sane(int h) {
  struct apz_context *c = apz_ctx(h, "selftest");
  int limit = (1 << (c->llr_w - 1)) - 1;
  int sat = (1 << (c->sm_w - 1)) - 1;
  int p;
  int y;
  int i;
  int ok = 1;
  for (p = 1; p <= c->passes; p++) {
    for (y = 0; y < APZ_CODED_BITS; y++) {
      int value = apz_m_ext(h, p, y);
      ok &= value >= -limit && value <= limit;
    }
    if (p % 2) {
      ok &= apz_m_dbg_inner_alpha(h, p, 0) == -sat;
      ok &= apz_m_dbg_inner_beta(h, p, c->symbols) == 0;
      for (i = 0; i <= c->symbols; i++) {
        ok &= abs(apz_m_dbg_inner_alpha(h, p, i)) <= sat;
        ok &= abs(apz_m_dbg_inner_beta(h, p, i)) <= sat;
      }
    } else {
      for (i = 1; i < 4; i++) {
        ok &= apz_m_dbg_outer_alpha(h, p, 0, i) == -sat;
        ok &= apz_m_dbg_outer_beta(h, p, c->info_bits, i) == -sat;
      }
      for (y = 0; y <= c->info_bits; y++) {
        for (i = 1; i < 4; i++) {
          ok &= abs(apz_m_dbg_outer_alpha(h, p, y, i)) <= sat;
          ok &= abs(apz_m_dbg_outer_beta(h, p, y, i)) <= sat;
        }
      }
    }
  }
  return ok;
}

static void run_decode_case(const struct decode_case *d, int seed) {
  int h = apz_m_new(d->m_log2, d->rate23, d->nz_max, d->llr_w, 8, d->n_outer, 32);
  int steps = apz_m_info_bits(h);
  int iterations;
  int float_iterations;
  int overflow;
  int agree = 1;
  int t;
  double start;
  double fixed_time;

  apz_m_data_random(h, seed);
  apz_m_encode(h);
  apz_m_channel(h, seed + 1, d->ks_milli, d->kb_milli, d->burst_ppm, d->burst_slots);
  apz_m_compress(h);
  overflow = apz_m_cs_ovf_count(h);
  apz_m_dec_init(h, apz_m_nominal_scale(d->ks_milli, d->kb_milli),
                 apz_m_nominal_erase(d->ks_milli));
  start = seconds();
  iterations = apz_m_decode(h, 16, 1);
  fixed_time = seconds() - start;
  float_iterations = apz_m_decode_float(h, d->ks_milli, d->kb_milli, 16, 1);
  for (t = 0; t < steps; t++) {
    agree &= apz_m_dec_bit(h, 2 * iterations, t) == apz_m_float_dec_bit(h, t);
  }

  printf("decode M=%3d rate=%s nz_max=%d llr_w=%d n_outer=%2d Ks=%.3f Kb=%.4f bursts=%d/%d "
         "overflow=%d: fixed %d it crc %d errors %d (%.2f s), float %d it crc %d errors %d\n",
         1 << d->m_log2, d->rate23 ? "2/3" : "1/2", d->nz_max, d->llr_w, d->n_outer,
         d->ks_milli / 1000.0, d->kb_milli / 1000.0, d->burst_ppm, d->burst_slots, overflow,
         iterations, apz_m_dec_last_crc(h), apz_m_dec_bit_errors(h, 2 * iterations), fixed_time,
         float_iterations, apz_m_float_crc_ok(h), apz_m_float_bit_errors(h));

  check(apz_m_dec_last_crc(h) && apz_m_dec_bit_errors(h, 2 * iterations) == 0,
        "fixed decode M=%d rate23=%d nz_max=%d llr_w=%d n_outer=%d", 1 << d->m_log2, d->rate23,
        d->nz_max, d->llr_w, d->n_outer);
  check(apz_m_float_crc_ok(h) && apz_m_float_bit_errors(h) == 0,
        "float decode M=%d rate23=%d nz_max=%d llr_w=%d n_outer=%d", 1 << d->m_log2, d->rate23,
        d->nz_max, d->llr_w, d->n_outer);
  check(agree, "fixed and float decisions agree");
  check(memory_sane(h), "extrinsic and state-metric ranges");
  apz_m_free(h);
}

static void test_decode(void) {
  static const int background[4] = {50, 25, 13, 6};
  struct decode_case d;
  int m;
  int r;
  int value;

  /* every order and rate at default widths */
  for (m = 4; m <= 7; m++) {
    for (r = 0; r < 2; r++) {
      d.m_log2 = m;
      d.rate23 = r;
      d.nz_max = 4;
      d.llr_w = 6;
      d.n_outer = 8;
      d.ks_milli = r ? 5000 : 2000;
      d.kb_milli = background[m - 4];
      d.burst_ppm = 0;
      d.burst_slots = 0;
      run_decode_case(&d, 10 * m + r);
    }
  }

  /* parameter ranges at M = 16 */
  d.m_log2 = 4;
  d.rate23 = 0;
  d.kb_milli = 50;
  d.llr_w = 6;
  d.n_outer = 8;
  d.ks_milli = 2000;
  for (value = 2; value <= 8; value++) {
    d.nz_max = value;
    run_decode_case(&d, 100 + value);
  }
  d.nz_max = 4;
  for (value = 5; value <= 8; value++) {
    d.llr_w = value;
    d.ks_milli = value == 5 ? 4500 : 2000;
    run_decode_case(&d, 200 + value);
  }
  d.llr_w = 6;
  for (value = 4; value <= 16; value *= 2) {
    d.n_outer = value;
    d.rate23 = 0;
    d.ks_milli = 2000;
    run_decode_case(&d, 300 + value);
    d.rate23 = 1;
    d.ks_milli = 5000;
    run_decode_case(&d, 400 + value);
  }

  /* erasure bursts */
  d.n_outer = 8;
  d.rate23 = 0;
  d.ks_milli = 3000;
  d.burst_ppm = 3000;
  d.burst_slots = 24;
  run_decode_case(&d, 500);
}

/*
 * Every recorded state metric, extrinsic and decision is recomputed here from
 * its neighbours and the initial-value table of the segments and windows,
 * with a maxstar tree written as a recursive split.
 */

static int own_sat(int value, int width) {
  int limit = (1 << (width - 1)) - 1;
  return value > limit ? limit : value < -limit ? -limit : value;
}

static int own_maxstar(int a, int b) {
  static const int table[21] = {6, 5, 5, 4, 4, 3, 3, 3, 3, 2, 2, 2, 2, 1, 1, 1, 1, 1, 1, 1, 1};
  int d = abs(a - b);
  return (a > b ? a : b) + (d < 21 ? table[d] : 0);
}

static int own_tree(const int *values, int count) {
  if (count == 1) {
    return values[0];
  }
  return own_maxstar(own_tree(values, count / 2), own_tree(values + count / 2, count / 2));
}

static int inner_alpha_used(int h, int p, int k, int length, int sat) {
  if (k == 0) {
    return -sat;
  }
  if (k % length == 0) {
    return p >= 3 ? apz_m_dbg_inner_alpha(h, p - 2, k) : 0;
  }
  return apz_m_dbg_inner_alpha(h, p, k);
}

static int inner_beta_used(int h, int p, int k, int length, int symbols) {
  if (k == symbols) {
    return 0;
  }
  if (k % length != 0 && (k % length) % 32 == 0) {
    return p >= 3 ? apz_m_dbg_inner_beta(h, p - 2, k) : 0;
  }
  return apz_m_dbg_inner_beta(h, p, k);
}

static int check_inner_pass(int h, int p) {
  struct apz_context *c = apz_ctx(h, "selftest");
  int m = c->m_log2;
  int slots = 1 << m;
  int sat = (1 << (c->sm_w - 1)) - 1;
  int length = c->symbols / (slots <= 64 ? 64 / slots : 1);
  int ok = 1;
  int k;

  for (k = 0; k < c->symbols; k++) {
    int prior[APZ_MAX_M_LOG2];
    int gamma[2][APZ_MAX_SLOTS];
    int list[4][APZ_MAX_SLOTS];
    int fill[4] = {0, 0, 0, 0};
    int sg[2][2];
    int alpha = inner_alpha_used(h, p, k, length, sat);
    int beta = inner_beta_used(h, p, k + 1, length, c->symbols);
    int word;
    int state;
    int i;

    for (i = 0; i < m; i++) {
      prior[i] = p == 1 ? 0 : apz_m_ext(h, p - 1, m * k + i);
    }
    for (state = 0; state < 2; state++) {
      for (word = 0; word < slots; word++) {
        int accumulated = state;
        int label = 0;
        int parity = 0;
        gamma[state][word] = 0;
        for (i = 0; i < m; i++) {
          int bit = (word >> (m - 1 - i)) & 1;
          accumulated ^= bit;
          parity ^= bit;
          label = 2 * label + accumulated;
          gamma[state][word] += bit ? prior[i] : 0;
        }
        gamma[state][word] += apz_m_ch_metric(h, k, apz_m_slot_of_label(m, label));
        list[2 * state + (state ^ parity)][fill[2 * state + (state ^ parity)]++] =
            gamma[state][word];
      }
    }
    for (state = 0; state < 4; state++) {
      sg[state >> 1][state & 1] = own_tree(list[state], slots / 2);
    }

    ok &= apz_m_dbg_inner_alpha(h, p, k + 1) ==
          own_sat(own_maxstar(sg[0][1], alpha + sg[1][1]) - own_maxstar(sg[0][0], alpha + sg[1][0]),
                  c->sm_w);
    ok &= apz_m_dbg_inner_beta(h, p, k) ==
          own_sat(own_maxstar(sg[1][0], sg[1][1] + beta) - own_maxstar(sg[0][0], sg[0][1] + beta),
                  c->sm_w);

    for (i = 0; i < m; i++) {
      int leaves[2][2 * APZ_MAX_SLOTS];
      int count[2] = {0, 0};
      for (word = 0; word < slots; word++) {
        int bit = (word >> (m - 1 - i)) & 1;
        int parity = apz_parity(word);
        for (state = 0; state < 2; state++) {
          leaves[bit][count[bit]++] =
              (state ? alpha : 0) + gamma[state][word] + ((state ^ parity) ? beta : 0);
        }
      }
      ok &= apz_m_ext(h, p, m * k + i) ==
            own_sat(own_tree(leaves[1], slots) - own_tree(leaves[0], slots) - prior[i], c->llr_w);
    }
  }
  return ok;
}

static int outer_used(int h, int p, int t, int s, int forward, int length, int steps, int sat) {
  int before = p >= 4;
  if (forward) {
    if (t == 0) {
      return s ? -sat : 0;
    }
    if (s == 0) {
      return 0;
    }
    if (t % length == 0) {
      return before ? apz_m_dbg_outer_alpha(h, p - 2, t, s) : 0;
    }
    return apz_m_dbg_outer_alpha(h, p, t, s);
  }
  if (t == steps) {
    return s ? -sat : 0;
  }
  if (s == 0) {
    return 0;
  }
  if (t % length != 0 && (t % length) % 32 == 0) {
    return before ? apz_m_dbg_outer_beta(h, p - 2, t, s) : 0;
  }
  return apz_m_dbg_outer_beta(h, p, t, s);
}

static int check_outer_pass(int h, int p) {
  struct apz_context *c = apz_ctx(h, "selftest");
  int steps = c->info_bits;
  int sat = (1 << (c->sm_w - 1)) - 1;
  int length = (steps + c->n_outer - 1) / c->n_outer;
  int ok = 1;
  int t;

  for (t = 0; t < steps; t++) {
    int x0 = c->rate23 ? (t % 2 ? -1 : 3 * (t / 2)) : 2 * t;
    int x1 = c->rate23 ? 3 * (t / 2) + 1 + t % 2 : 2 * t + 1;
    int prior0 = x0 >= 0 ? apz_m_ext(h, p - 1, apz_m_qpp(x0)) : 0;
    int prior1 = apz_m_ext(h, p - 1, apz_m_qpp(x1));
    int alpha[4];
    int beta[4];
    int forward[4];
    int backward[4];
    int leaves[3][2][4];
    int count[3][2] = {{0, 0}, {0, 0}, {0, 0}};
    int state;
    int u;
    int n;

    for (state = 0; state < 4; state++) {
      alpha[state] = outer_used(h, p, t, state, 1, length, steps, sat);
      beta[state] = outer_used(h, p, t + 1, state, 0, length, steps, sat);
      forward[state] = -100000;
      backward[state] = -100000;
    }
    for (state = 0; state < 4; state++) {
      for (u = 0; u < 2; u++) {
        int u1 = state >> 1;
        int u2 = state & 1;
        int c0 = u ^ u2;
        int c1 = u ^ u1 ^ u2;
        int next = 2 * u + u1;
        int gamma = c0 * prior0 + c1 * prior1;
        int value = alpha[state] + gamma + beta[next];
        forward[next] = forward[next] == -100000 ? alpha[state] + gamma
                                                 : own_maxstar(forward[next], alpha[state] + gamma);
        backward[state] = backward[state] == -100000 ? gamma + beta[next]
                                                     : own_maxstar(backward[state], gamma + beta[next]);
        leaves[0][u][count[0][u]++] = value;
        leaves[1][c0][count[1][c0]++] = value;
        leaves[2][c1][count[2][c1]++] = value;
      }
    }
    for (n = 1; n < 4; n++) {
      ok &= apz_m_dbg_outer_alpha(h, p, t + 1, n) == own_sat(forward[n] - forward[0], c->sm_w);
      ok &= apz_m_dbg_outer_beta(h, p, t, n) == own_sat(backward[n] - backward[0], c->sm_w);
    }
    ok &= apz_m_dec_bit(h, p, t) == (own_tree(leaves[0][1], 4) - own_tree(leaves[0][0], 4) > 0);
    if (x0 >= 0) {
      ok &= apz_m_ext(h, p, apz_m_qpp(x0)) ==
            own_sat(own_tree(leaves[1][1], 4) - own_tree(leaves[1][0], 4) - prior0, c->llr_w);
    }
    ok &= apz_m_ext(h, p, apz_m_qpp(x1)) ==
          own_sat(own_tree(leaves[2][1], 4) - own_tree(leaves[2][0], 4) - prior1, c->llr_w);
  }
  return ok;
}

static void test_recurrences(void) {
  static const int configs[6][5] = {
      {4, 0, 16, 6, 2000}, {4, 1, 8, 5, 3000}, {5, 0, 4, 7, 1800},
      {6, 1, 16, 8, 2500}, {7, 0, 8, 6, 1800}, {4, 0, 8, 6, 1500}};
  int i;
  for (i = 0; i < 6; i++) {
    const int *config = configs[i];
    int h = apz_m_new(config[0], config[1], 4, config[3], 8 - (i == 5) * 2, config[2], 32);
    int ok_inner = 1;
    int ok_outer = 1;
    int p;
    apz_m_data_random(h, 700 + i);
    apz_m_encode(h);
    apz_m_channel(h, 710 + i, config[4], 50 >> (config[0] - 4), 1000, 12);
    apz_m_dec_init(h, apz_m_nominal_scale(config[4], 50 >> (config[0] - 4)),
                   apz_m_nominal_erase(config[4]));
    apz_m_decode(h, 3, 0);
    for (p = 1; p <= 6; p++) {
      if (p % 2) {
        ok_inner &= check_inner_pass(h, p);
      } else {
        ok_outer &= check_outer_pass(h, p);
      }
    }
    check(ok_inner, "inner recurrences and boundaries M=%d", 1 << config[0]);
    check(ok_outer, "outer recurrences and boundaries M=%d rate23=%d n_outer=%d", 1 << config[0],
          config[1], config[2]);
    apz_m_free(h);
  }
}

/* stepwise passes equal a full decode, and clean and erased corner cases */
static void test_schedule(void) {
  int h = apz_m_new(4, 1, 4, 6, 8, 8, 32);
  int8_t snapshot[APZ_CODED_BITS];
  int same = 1;
  int p;
  int y;
  int iterations;
  int beat;
  int lane;
  double start;

  apz_m_data_random(h, 900);
  apz_m_encode(h);
  apz_m_channel(h, 901, 2500, 50, 0, 0);
  apz_m_dec_init(h, apz_m_nominal_scale(2500, 50), apz_m_nominal_erase(2500));
  check(apz_m_decode(h, 4, 0) == 4, "fixed iterations without early stop");
  for (y = 0; y < APZ_CODED_BITS; y++) {
    snapshot[y] = (int8_t)apz_m_ext(h, 8, y);
  }
  apz_m_dec_init(h, apz_m_nominal_scale(2500, 50), apz_m_nominal_erase(2500));
  for (p = 1; p <= 8; p++) {
    same &= apz_m_dec_pass(h) == p;
  }
  for (y = 0; y < APZ_CODED_BITS; y++) {
    same &= snapshot[y] == apz_m_ext(h, 8, y);
    same &= apz_m_ext(h, 0, y) == 0;
  }
  check(same, "stepwise passes equal a decode");

  /* clean channel passes at iteration 1 */
  apz_m_channel_clean(h, 1);
  apz_m_dec_init(h, 34, 24);
  iterations = apz_m_decode(h, 16, 1);
  check(iterations == 1 && apz_m_crc_ok(h, 2) && apz_m_dec_bit_errors(h, 2) == 0,
        "clean codeword passes at iteration 1");

  /* all erased runs to the limit and fails */
  for (beat = 0; beat < apz_m_frame_beats(h); beat++) {
    for (lane = 0; lane < 16; lane++) {
      apz_m_set_rx(h, beat, lane, 0, 1);
    }
  }
  apz_m_dec_init(h, 34, 24);
  iterations = apz_m_decode(h, 16, 1);
  check(iterations == 16 && !apz_m_dec_last_crc(h), "all-erased codeword fails at the limit");
  apz_m_free(h);

  /* a full 16-iteration decode per order */
  for (p = 4; p <= 7; p++) {
    h = apz_m_new(p, 0, 4, 6, 8, 8, 32);
    apz_m_data_random(h, 950 + p);
    apz_m_encode(h);
    apz_m_channel(h, 960 + p, 2500, 50, 0, 0);
    apz_m_dec_init(h, apz_m_nominal_scale(2500, 50), apz_m_nominal_erase(2500));
    start = seconds();
    apz_m_decode(h, 16, 0);
    printf("time of 16 fixed-point iterations at M=%d: %.2f s\n", 1 << p, seconds() - start);
    check(seconds() - start < 2.0, "16 iterations within 2 s at M=%d", 1 << p);
    apz_m_free(h);
  }
}

static void test_handles(void) {
  int handles[16];
  int i;
  int ok = 1;
  check(apz_m_new(3, 0, 4, 6, 8, 8, 32) == -1, "illegal m_log2");
  check(apz_m_new(4, 2, 4, 6, 8, 8, 32) == -1, "illegal rate");
  check(apz_m_new(4, 0, 9, 6, 8, 8, 32) == -1, "illegal nz_max");
  check(apz_m_new(4, 0, 4, 4, 8, 8, 32) == -1, "illegal llr_w");
  check(apz_m_new(4, 0, 4, 6, 11, 8, 32) == -1, "illegal sm_w");
  check(apz_m_new(4, 0, 4, 6, 8, 6, 32) == -1, "illegal n_outer");
  check(apz_m_new(4, 0, 4, 6, 8, 8, 16) == -1, "illegal win_len");
  for (i = 0; i < 16; i++) {
    handles[i] = apz_m_new(4 + i % 4, i % 2, 4, 6, 8, 8, 32);
    ok &= handles[i] >= 0;
  }
  for (i = 0; i < 16; i++) {
    ok &= apz_m_data_bytes(handles[i]) == (i % 2 ? 1255 : 940);
    apz_m_free(handles[i]);
  }
  check(ok, "sixteen live handles");
}

/* a decoder built from a frame's codeword beats gives the frame's own extrinsics */
static void test_capture(int m_log2, int rate23) {
  static char from_frame[APZ_CODED_BITS];
  static char from_capture[APZ_CODED_BITS];
  int h;
  int g;
  int id;
  int beat;
  int p;
  int same = 1;
  h = apz_m_new(m_log2, rate23, 4, 6, 8, 8, APZ_WIN_LEN);
  apz_m_data_random(h, 77 + m_log2);
  apz_m_encode(h);
  apz_m_channel(h, 91 + m_log2, 1100, 20, 20000, 40);
  apz_m_dec_init(h, apz_m_nominal_scale(1100, 20), apz_m_nominal_erase(1100));
  id = apz_m_capture_new();
  for (beat = apz_m_marker_beats(h); beat < apz_m_frame_beats(h); beat++) {
    long long data = 0;
    int erased = 0;
    int lane;
    for (lane = 0; lane < APZ_LANES; lane++) {
      data |= (long long)apz_m_rx_count(h, beat, lane) << (4 * lane);
      erased |= apz_m_rx_erased(h, beat, lane) << lane;
    }
    apz_m_capture_beat(id, data, erased);
  }
  g = apz_m_capture_decoder(id, m_log2, rate23, 4, 6, 8, 8, APZ_WIN_LEN,
                            apz_m_nominal_scale(1100, 20), apz_m_nominal_erase(1100));
  check(g >= 0, "decoder from a capture M=%d", 1 << m_log2);
  check(apz_m_capture_decoder(id, m_log2 == 7 ? 6 : m_log2 + 1, rate23, 4, 6, 8, 8, APZ_WIN_LEN,
                              20, 9) < 0,
        "capture of another order refused M=%d", 1 << m_log2);
  apz_m_capture_free(id);
  for (p = 1; p <= 6 && g >= 0; p++) {
    apz_m_ext_pass(h, p, from_frame);
    apz_m_ext_pass(g, p, from_capture);
    same &= memcmp(from_frame, from_capture, APZ_CODED_BITS) == 0;
  }
  check(same, "capture extrinsics of passes 1 to 6 M=%d", 1 << m_log2);
  apz_m_free(h);
  if (g >= 0) apz_m_free(g);
}

/* the capture of every aperture rebuilds the decoder of the stream */
static void test_capture_ap(void) {
  static char from_frame[APZ_CODED_BITS];
  static char from_capture[APZ_CODED_BITS];
  static const int given[3] = {0, 1, 3};
  int h = apz_m_new(5, 0, 4, 7, 8, 8, APZ_WIN_LEN);
  int scale[4];
  int erase[4];
  int same = 1;
  int beat;
  int id;
  int g;
  int a;
  int p;

  apz_m_data_random(h, 83);
  apz_m_encode(h);
  apz_m_ap_enable(h, 0xB);
  for (a = 0; a < 4; a++) {
    apz_m_channel_ap(h, a, 84, 900 - 150 * a, 4, 20000, 20, 4 * a);
    scale[a] = apz_m_nominal_scale(900 - 150 * a, 4);
    erase[a] = apz_m_nominal_erase(900 - 150 * a);
    apz_m_set_job_ap(h, a, scale[a], erase[a]);
  }
  apz_m_dec_init_ap(h);

  id = apz_m_capture_new();
  for (beat = apz_m_marker_beats(h); beat < apz_m_frame_beats(h); beat++) {
    int i;
    for (i = 0; i < 3; i++) {
      long long data = 0;
      int erased = 0;
      int lane;
      for (lane = 0; lane < APZ_LANES; lane++) {
        data |= (long long)apz_m_rx_count_ap(h, given[i], beat, lane) << (4 * lane);
        erased |= apz_m_rx_erased_ap(h, given[i], beat, lane) << lane;
      }
      apz_m_capture_beat_ap(id, given[i], data, erased);
    }
  }
  g = apz_m_capture_decoder_ap(id, 5, 0, 4, 7, 8, 8, APZ_WIN_LEN, scale[0], erase[0], scale[1],
                               erase[1], scale[2], erase[2], scale[3], erase[3]);
  apz_m_capture_free(id);
  check(g >= 0, "decoder from a capture of three apertures");
  for (p = 1; p <= 4 && g >= 0; p++) {
    apz_m_ext_pass(h, p, from_frame);
    apz_m_ext_pass(g, p, from_capture);
    same &= memcmp(from_frame, from_capture, APZ_CODED_BITS) == 0;
  }
  check(same, "capture of three apertures, extrinsics of passes 1 to 4");
  apz_m_free(h);
  if (g >= 0) apz_m_free(g);
}

/* channel of each aperture */

static int same_stream(int h, int a, int g, int b) {
  int beats = apz_m_frame_beats(h);
  int beat;
  int lane;
  int same = 1;
  for (beat = 0; beat < beats; beat++) {
    for (lane = 0; lane < APZ_LANES; lane++) {
      same &= apz_m_rx_count_ap(h, a, beat, lane) == apz_m_rx_count_ap(g, b, beat, lane);
      same &= apz_m_rx_erased_ap(h, a, beat, lane) == apz_m_rx_erased_ap(g, b, beat, lane);
    }
  }
  return same;
}

/*
 * Dead time against its definition: with the same seed the counts are those
 * of the draw without dead time, and a slot is erased when the draw without
 * dead time erased it or it lies within dead slots after the latest detection.
 */
static int dead_time_holds(int h, int g, int a, int dead, int *detections) {
  int beats = apz_m_frame_beats(h);
  int last = -1000000;
  int ok = 1;
  int beat;
  int lane;
  *detections = 0;
  for (beat = 0; beat < beats; beat++) {
    for (lane = 0; lane < APZ_LANES; lane++) {
      int slot = beat * APZ_LANES + lane;
      int count = apz_m_rx_count_ap(g, a, beat, lane);
      int erased = apz_m_rx_erased_ap(g, a, beat, lane);
      int expect = apz_m_rx_erased_ap(h, a, beat, lane) || (slot - last >= 1 && slot - last <= dead);
      ok &= count == apz_m_rx_count_ap(h, a, beat, lane);
      ok &= erased == expect;
      if (!erased && count > 0) {
        last = slot;
        (*detections)++;
      }
    }
  }
  return ok;
}

static void test_channel_ap(void) {
  int h = apz_m_new(6, 0, 4, 7, 8, 8, APZ_WIN_LEN);
  int g = apz_m_new(6, 0, 4, 7, 8, 8, APZ_WIN_LEN);
  int detections = 0;
  int a;

  apz_m_data_random(h, 21);
  apz_m_encode(h);
  apz_m_data_random(g, 21);
  apz_m_encode(g);

  /* aperture 0 without dead time is the plain channel */
  apz_m_channel(h, 0x7ffffff3, 1300, 30, 40000, 30);
  apz_m_channel_ap(g, 0, 0x7ffffff3, 1300, 30, 40000, 30, 0);
  check(same_stream(h, 0, g, 0), "aperture 0 without dead time equals the plain channel");
  apz_m_channel(h, -5, 700, 200, 0, 0);
  apz_m_channel_ap(g, 0, -5, 700, 200, 0, 0, 0);
  check(same_stream(h, 0, g, 0), "aperture 0 equals the plain channel, negative seed");

  /* aperture a draws from seed + 2^32 a */
  apz_m_ap_enable(g, 15);
  apz_m_ap_enable(h, 15);
  for (a = 1; a < 4; a++) {
    struct apz_context *c = apz_ctx(h, "selftest");
    apz_m_channel_ap(g, a, 1234, 1300, 30, 40000, 30, 0);
    apz_channel_poisson(c, a, 1234 + ((uint64_t)a << 32), 1.3, 0.03, 40000, 30, 0);
    check(same_stream(h, a, g, a), "aperture %d draws from its own seed", a);
  }
  check(!same_stream(g, 1, g, 2), "apertures 1 and 2 draw apart");

  /* dead time, alone and with bursts, crossing beats and symbols */
  for (a = 0; a < 4; a++) {
    static const int dead[4] = {1, 7, 16, 70};
    int ok;
    apz_m_channel_ap(h, a, 555 + a, 2000, 60, a % 2 ? 30000 : 0, 12, 0);
    apz_m_channel_ap(g, a, 555 + a, 2000, 60, a % 2 ? 30000 : 0, 12, dead[a]);
    ok = dead_time_holds(h, g, a, dead[a], &detections);
    check(ok && detections > 1000, "dead time of %d slots in aperture %d (%d detections)",
          dead[a], a, detections);
  }

  /* a disabled aperture reads as erased with count 0 */
  apz_m_ap_enable(g, 0x5);
  check(apz_m_rx_erased_ap(g, 1, 40, 3) == 1 && apz_m_rx_count_ap(g, 3, 100, 0) == 0 &&
            apz_m_rx_erased_ap(g, 3, 100, 0) == 1,
        "disabled apertures read as erased");
  apz_m_free(h);
  apz_m_free(g);
}

/*
 * Four apertures at relative signals 1.0, 0.8, 0.6 and 0.4 decode a frame
 * that aperture 0 alone loses, in both decoders; an aperture absent for the
 * whole frame changes neither decoder.
 */
static void test_combining(void) {
  static const int relative[4] = {1000, 800, 600, 400};
  static char alone[APZ_CODED_BITS];
  static char with_absent[APZ_CODED_BITS];
  int h = apz_m_new(4, 0, 4, 7, 8, 8, APZ_WIN_LEN);
  int g = apz_m_new(4, 0, 4, 7, 8, 8, APZ_WIN_LEN);
  int ks0 = 500;
  int kb = 1;
  int iterations;
  int agree = 1;
  int same = 1;
  int beat;
  int lane;
  int a;
  int t;
  int p;

  apz_m_data_random(h, 31);
  apz_m_encode(h);
  for (a = 0; a < 4; a++) {
    int ks = ks0 * relative[a] / 1000;
    apz_m_channel_ap(h, a, 32, ks, kb, 0, 0, 0);
    apz_m_set_job_ap(h, a, apz_m_nominal_scale(ks, kb), apz_m_nominal_erase(ks));
  }
  apz_m_decode_float_ap(h, 16, 1);
  check(apz_m_float_bit_errors(h) > 0, "aperture 0 alone loses the frame (float)");
  apz_m_dec_init_ap(h);
  iterations = apz_m_decode(h, 16, 1);
  check(apz_m_dec_bit_errors(h, 2 * iterations) > 0, "aperture 0 alone loses the frame (fixed)");

  apz_m_ap_enable(h, 15);
  apz_m_decode_float_ap(h, 16, 1);
  check(apz_m_float_crc_ok(h) && apz_m_float_bit_errors(h) == 0,
        "four apertures decode the frame (float)");
  apz_m_dec_init_ap(h);
  iterations = apz_m_decode(h, 16, 1);
  check(apz_m_dec_last_crc(h) && apz_m_dec_bit_errors(h, 2 * iterations) == 0,
        "four apertures decode the frame (fixed, %d iterations)", iterations);
  for (t = 0; t < apz_m_info_bits(h); t++) {
    agree &= apz_m_dec_bit(h, 2 * iterations, t) == apz_m_float_dec_bit(h, t);
  }
  check(agree, "four apertures, fixed and float decisions agree");

  /* four apertures with dead time and bursts */
  for (a = 0; a < 4; a++) {
    int ks = 2 * ks0 * relative[a] / 1000;
    apz_m_channel_ap(h, a, 33, ks, kb, 5000, 20, 24);
  }
  apz_m_decode_float_ap(h, 16, 1);
  apz_m_dec_init_ap(h);
  iterations = apz_m_decode(h, 16, 1);
  check(apz_m_float_bit_errors(h) == 0 && apz_m_dec_bit_errors(h, 2 * iterations) == 0,
        "four apertures with dead time and bursts decode the frame");

  /* aperture 2 present but erased at every slot */
  apz_m_data_random(g, 31);
  apz_m_encode(g);
  apz_m_channel_ap(h, 0, 34, 1000, 5, 0, 0, 0);
  apz_m_channel_ap(g, 0, 34, 1000, 5, 0, 0, 0);
  apz_m_set_job_ap(g, 0, apz_m_job_scale_ap(h, 0), apz_m_job_erase_ap(h, 0));
  apz_m_set_job_ap(g, 2, 60, 700);
  apz_m_set_rates_ap(g, 2, 800, 5);
  apz_m_ap_enable(h, 1);
  apz_m_ap_enable(g, 5);
  for (beat = 0; beat < apz_m_frame_beats(g); beat++) {
    for (lane = 0; lane < APZ_LANES; lane++) {
      apz_m_set_rx_ap(g, 2, beat, lane, (beat + lane) % 3, 1);
    }
  }
  apz_m_dec_init_ap(h);
  apz_m_dec_init_ap(g);
  for (p = 1; p <= 6; p++) {
    apz_m_ext_pass(h, p, alone);
    apz_m_ext_pass(g, p, with_absent);
    same &= memcmp(alone, with_absent, APZ_CODED_BITS) == 0;
  }
  check(same, "an aperture erased throughout leaves the fixed-point extrinsics unchanged");
  apz_m_decode_float_ap(h, 4, 0);
  for (t = 0; t < apz_m_info_bits(h); t++) {
    alone[t] = (char)apz_m_float_dec_bit(h, t);
  }
  apz_m_decode_float_ap(g, 4, 0);
  same = 1;
  for (t = 0; t < apz_m_info_bits(h); t++) {
    same &= alone[t] == apz_m_float_dec_bit(g, t);
  }
  check(same, "an aperture erased throughout leaves the float decisions unchanged");
  apz_m_free(h);
  apz_m_free(g);
}

/* aperture combiner, worked by hand */

static void comb_beat(int h, int cycle, int aperture, uint64_t data, int number, int erased) {
  apz_m_comb_beat(h, cycle, aperture, (long long)data,
                  (int)(((uint32_t)number << 16) | (uint32_t)erased));
}

static int comb_is(int h, int index, int number, int cycle, int absent) {
  return index < apz_m_comb_outputs(h) && apz_m_comb_out_number(h, index) == number &&
         apz_m_comb_out_cycle(h, index) == cycle && apz_m_comb_out_absent(h, index) == absent;
}

static int comb_lanes(int h, int index, int aperture, uint64_t data, int erased) {
  return (uint64_t)apz_m_comb_out_data(h, index, aperture) == data &&
         apz_m_comb_out_erased(h, index, aperture) == erased;
}

/* delay 35 is two beats and three lanes; beat 11 is missing, so 14 is absent */
static void test_comb_shift(void) {
  int h = apz_m_comb_new(1, 2);
  apz_m_comb_config(h, 0, 1, 35);
  apz_m_comb_restart(h, 0);
  comb_beat(h, 1, 0, 0xFEDCBA9876543210ull, 10, 0x8000);
  comb_beat(h, 2, 0, 0x0123456789ABCDEFull, 11, 0x0001);
  comb_beat(h, 3, 0, 0x1111111111111111ull, 13, 0x0000);
  apz_m_comb_run(h, 20);
  check(apz_m_comb_outputs(h) == 4, "combiner shift: four beats");
  check(comb_is(h, 0, 12, 3, 0) && comb_lanes(h, 0, 0, 0xCBA9876543210000ull, 0x0007),
        "combiner shift: first beat after the restart has no held beat");
  check(comb_is(h, 1, 13, 4, 0) && comb_lanes(h, 1, 0, 0x3456789ABCDEFFEDull, 0x000C),
        "combiner shift: lanes 0 to 2 from the held beat");
  check(comb_is(h, 2, 14, 5, 1) && comb_lanes(h, 2, 0, 0x0000000000000012ull, 0xFFF8),
        "combiner shift: absent beat keeps the held lanes");
  check(comb_is(h, 3, 15, 6, 0) && comb_lanes(h, 3, 0, 0x1111111111111000ull, 0x0007),
        "combiner shift: held beat of an absent beat is missing");
  check(apz_m_comb_absent(h, 0) == 1 && apz_m_comb_late(h, 0) == 0, "combiner shift: events");
  check(apz_m_comb_case(h, APZ_COMB_JUMP) == 1 && apz_m_comb_case(h, APZ_COMB_BACKLOG) == 1,
        "combiner shift: one jump, one beat left behind another");
  apz_m_comb_free(h);
}

/* aperture 1 one beat behind in its numbers with one beat of delay, across the wrap */
static void test_comb_wrap(void) {
  int h = apz_m_comb_new(2, 1);
  int i;
  int ok = 1;
  apz_m_comb_config(h, 1, 1, 16);
  apz_m_comb_restart(h, 0);
  for (i = 0; i < 4; i++) {
    int n = (0xFFFE + i) & 0xFFFF;
    comb_beat(h, 10 + i, 0, 0x0001000100010001ull * (uint64_t)n, n, 0x0F0F);
    comb_beat(h, 10 + i, 1, ~(0x0001000100010001ull * (uint64_t)n), (n + 0xFFFF) & 0xFFFF, 0);
  }
  comb_beat(h, 14, 1, 0, 0xFFFF, 0);
  for (i = 2; i <= 35; i++) {
    comb_beat(h, 12 + i, 0, 0, i, 0);
  }
  apz_m_comb_run(h, 100);
  check(apz_m_comb_outputs(h) == 6, "combiner wrap: six beats");
  for (i = 0; i < 4; i++) {
    int n = (0xFFFE + i) & 0xFFFF;
    ok &= comb_is(h, i, n, 11 + i, 0);
    ok &= comb_lanes(h, i, 0, 0x0001000100010001ull * (uint64_t)n, 0x0F0F);
    ok &= comb_lanes(h, i, 1, ~(0x0001000100010001ull * (uint64_t)n), 0);
  }
  check(ok, "combiner wrap: beats 0xFFFE to 1 paired by delayed number");
  check(comb_is(h, 4, 2, 47, 2) && comb_is(h, 5, 3, 48, 2),
        "combiner wrap: beats 2 and 3 leave at T + 32 without aperture 1");
  check(apz_m_comb_late(h, 1) == 1 && apz_m_comb_absent(h, 1) == 2 && apz_m_comb_late(h, 0) == 0,
        "combiner wrap: a beat not after the last is late");
  check(apz_m_comb_case(h, APZ_COMB_WRAP) == 1 && apz_m_comb_case(h, APZ_COMB_JOINT_START) == 1 &&
            apz_m_comb_case(h, APZ_COMB_FORCED) == 2,
        "combiner wrap: cases");
  apz_m_comb_free(h);
}

/* aperture 1 silent after the restart, aperture 2 disabled but sending */
static void test_comb_silent(void) {
  int h = apz_m_comb_new(3, 3);
  int i;
  int ok = 1;
  apz_m_comb_config(h, 1, 1, 0);
  apz_m_comb_config(h, 2, 0, 0);
  apz_m_comb_restart(h, 0);
  for (i = 0; i < 64; i++) {
    comb_beat(h, 1 + i, 0, 0x5555555555555555ull, 100 + i, 0);
    comb_beat(h, 1 + i, 2, 0x7777777777777777ull, 100 + i, 0);
  }
  comb_beat(h, 68, 1, 0, 110, 0);
  comb_beat(h, 70, 1, 0x2222222222222222ull, 132, 0);
  comb_beat(h, 71, 1, 0, 131, 0);
  apz_m_comb_run(h, 200);
  check(apz_m_comb_outputs(h) == 33, "combiner silent: 33 beats");
  for (i = 0; i < 32; i++) {
    ok &= comb_is(h, i, 100 + i, 36 + i, 2);
    ok &= comb_lanes(h, i, 0, 0x5555555555555555ull, 0) && comb_lanes(h, i, 1, 0, 0xFFFF) &&
          comb_lanes(h, i, 2, 0, 0xFFFF);
    ok &= apz_m_comb_out_run(h, i) == (i == 31 ? 2 : 0);
  }
  check(ok, "combiner silent: beat T leaves when aperture 0 presents T + 32");
  check(comb_is(h, 32, 132, 73, 0) && comb_lanes(h, 32, 1, 0x2222222222222222ull, 0),
        "combiner silent: the silent aperture joins at the next beat");
  check(apz_m_comb_absent(h, 1) == 32 && apz_m_comb_absent_runs(h, 1) == 1 &&
            apz_m_comb_late(h, 1) == 2 && apz_m_comb_absent(h, 2) == 0 && apz_m_comb_late(h, 2) == 0,
        "combiner silent: 32 absent, one run, late before T and not after the last");
  check(apz_m_comb_case(h, APZ_COMB_FORCED_SILENT) == 32 &&
            apz_m_comb_case(h, APZ_COMB_LATE_BEFORE) == 1 &&
            apz_m_comb_case(h, APZ_COMB_LATE_OLD) == 1 && apz_m_comb_case(h, APZ_COMB_IGNORED) == 64,
        "combiner silent: cases");
  apz_m_comb_free(h);
}

/* a beat 64 ahead is discarded but still moves the last number, which forces the beats */
static void test_comb_window(void) {
  int h = apz_m_comb_new(2, 2);
  int i;
  int ok = 1;
  apz_m_comb_config(h, 1, 1, 0);
  apz_m_comb_restart(h, 0);
  comb_beat(h, 1, 0, 1, 500, 0);
  comb_beat(h, 1, 1, 2, 500, 0);
  comb_beat(h, 2, 0, 3, 565, 0);
  comb_beat(h, 2, 1, 4, 501, 0);
  apz_m_comb_run(h, 39);
  comb_beat(h, 40, 0, 5, 597, 0);
  apz_m_comb_run(h, 200);
  check(apz_m_comb_outputs(h) == 66, "combiner window: 66 beats");
  check(comb_is(h, 0, 500, 3, 0) && comb_is(h, 1, 501, 4, 1), "combiner window: 500 and 501");
  for (i = 2; i < 34; i++) {
    ok &= comb_is(h, i, 500 + i, 3 + i, 3);
    ok &= apz_m_comb_out_run(h, i) == (i == 32 ? 1 : i == 33 ? 2 : 0);
  }
  for (i = 34; i < 66; i++) {
    ok &= comb_is(h, i, 500 + i, 8 + i, 3);
  }
  check(ok, "combiner window: forced beats and absent runs");
  check(apz_m_comb_late(h, 0) == 1 && apz_m_comb_absent(h, 0) == 65 &&
            apz_m_comb_absent(h, 1) == 64 && apz_m_comb_absent_runs(h, 0) == 1 &&
            apz_m_comb_absent_runs(h, 1) == 1,
        "combiner window: events");
  check(apz_m_comb_case(h, APZ_COMB_LATE_OUTSIDE) == 1 &&
            apz_m_comb_case(h, APZ_COMB_WINDOW_EDGE) == 1,
        "combiner window: cases");
  apz_m_comb_free(h);
}

/* the earliest of two first beats across the wrap sets the timebase */
static void test_comb_start(void) {
  int h = apz_m_comb_new(2, 1);
  apz_m_comb_config(h, 1, 1, 0);
  apz_m_comb_restart(h, 0);
  comb_beat(h, 1, 0, 9, 1, 0);
  comb_beat(h, 1, 1, 8, 0xFFFE, 0);
  comb_beat(h, 2, 1, 7, 0xFFFF, 0);
  comb_beat(h, 3, 1, 6, 0, 0);
  comb_beat(h, 4, 1, 5, 1, 0);
  apz_m_comb_run(h, 50);
  check(apz_m_comb_outputs(h) == 4 && comb_is(h, 0, 0xFFFE, 2, 1) && comb_is(h, 1, 0xFFFF, 3, 1) &&
            comb_is(h, 2, 0, 4, 1) && comb_is(h, 3, 1, 5, 0) && comb_lanes(h, 3, 0, 9, 0) &&
            comb_lanes(h, 3, 1, 5, 0),
        "combiner start: timebase at the earlier number");
  apz_m_comb_free(h);
}

/* combined beats that left before a restart still reach the ingest, those of a reset do not */
static void test_comb_restart(void) {
  int h = apz_m_comb_new(1, 3);
  int g = apz_m_comb_new(1, 3);
  int i;
  for (i = 0; i < 5; i++) {
    comb_beat(h, i, 0, (uint64_t)i, i, 0);
    comb_beat(g, i, 0, (uint64_t)i, i, 0);
  }
  apz_m_comb_restart(h, 4);
  apz_m_comb_reset(g, 4);
  comb_beat(h, 5, 0, 100, 100, 0);
  comb_beat(g, 5, 0, 100, 100, 0);
  apz_m_comb_run(h, 20);
  apz_m_comb_run(g, 20);
  check(apz_m_comb_outputs(h) == 6 && comb_is(h, 2, 2, 5, 0) && comb_is(h, 4, 4, 7, 0) &&
            comb_is(h, 5, 100, 8, 0) && comb_lanes(h, 5, 0, 100, 0),
        "combiner restart: beats 2 to 4 leave after it, new timebase from the next cycle");
  check(apz_m_comb_outputs(g) == 2 && comb_is(g, 0, 0, 3, 0) && comb_is(g, 1, 100, 8, 0) &&
            comb_lanes(g, 1, 0, 100, 0),
        "combiner reset: beats 1 to 4 dropped, new timebase from the next cycle");
  check(apz_m_comb_case(h, APZ_COMB_ACROSS_RESTART) == 3 &&
            apz_m_comb_case(g, APZ_COMB_DROPPED) == 4 &&
            apz_m_comb_case(h, APZ_COMB_FIRST_AFTER) == 2,
        "combiner restart and reset: cases");
  apz_m_comb_free(h);
  apz_m_comb_free(g);
}

/*
 * aperture 0 delayed 31 beats, aperture 1 without delay 32 beats later in
 * arrival: beat T is complete in the cycle in which aperture 0 presents the
 * undelayed number T + 32, and only the next one leaves without aperture 1
 */
static void test_comb_undelayed(void) {
  int h = apz_m_comb_new(2, 2);
  int i;
  int ok = 1;
  apz_m_comb_config(h, 0, 1, 496);
  apz_m_comb_config(h, 1, 1, 0);
  apz_m_comb_restart(h, 0);
  for (i = 0; i <= 71; i++) {
    comb_beat(h, 1 + i, 0, (uint64_t)i, i, 0);
    if (i >= 63 && i <= 70) {
      comb_beat(h, 1 + i, 1, 0x1000u + (uint64_t)(i - 32), i - 32, 0);
    }
  }
  apz_m_comb_run(h, 200);
  check(apz_m_comb_outputs(h) == 9, "combiner undelayed: nine beats");
  for (i = 0; i < 8; i++) {
    ok &= comb_is(h, i, 31 + i, 66 + i, 0);
    ok &= comb_lanes(h, i, 0, (uint64_t)i, 0) && comb_lanes(h, i, 1, 0x1000u + (uint64_t)(31 + i), 0);
  }
  check(ok, "combiner undelayed: beats 31 to 38 complete, aperture 0 stored 63 ahead");
  check(comb_is(h, 8, 39, 74, 2) && comb_lanes(h, 8, 0, 8, 0) && comb_lanes(h, 8, 1, 0, 0xFFFF),
        "combiner undelayed: beat 39 leaves when aperture 0 presents 71");
  check(apz_m_comb_late(h, 0) == 0 && apz_m_comb_late(h, 1) == 0 && apz_m_comb_absent(h, 0) == 0 &&
            apz_m_comb_absent(h, 1) == 1,
        "combiner undelayed: nothing late, one absent beat");
  check(apz_m_comb_case(h, APZ_COMB_LIMIT_COMPLETE) == 8 &&
            apz_m_comb_case(h, APZ_COMB_WINDOW_EDGE) == 9 &&
            apz_m_comb_case(h, APZ_COMB_FORCED) == 1,
        "combiner undelayed: cases");
  apz_m_comb_free(h);
}

/*
 * numbers of aperture 0 that go round the circle in two jumps of 32000 come back
 * to beat 110, which its buffer still holds while aperture 1 is silent
 */
static void test_comb_held(void) {
  int h = apz_m_comb_new(2, 1);
  int i;
  int ok = 1;
  apz_m_comb_config(h, 1, 1, 0);
  apz_m_comb_restart(h, 0);
  comb_beat(h, 1, 0, 0xA, 100, 0);
  comb_beat(h, 2, 0, 0xB, 110, 0);
  comb_beat(h, 3, 0, 0, 32110, 0);
  comb_beat(h, 4, 0, 0, 64110, 0);
  comb_beat(h, 5, 0, 0xC, 110, 0);
  comb_beat(h, 6, 0, 0, 142, 0);
  apz_m_comb_run(h, 100);
  check(apz_m_comb_outputs(h) == 11, "combiner held: eleven beats");
  check(comb_is(h, 0, 100, 4, 2) && comb_lanes(h, 0, 0, 0xA, 0),
        "combiner held: beat 100 leaves when the last number is 32010 ahead");
  for (i = 1; i < 10; i++) {
    ok &= comb_is(h, i, 100 + i, 6 + i, 3);
  }
  check(ok, "combiner held: beats 101 to 109 leave without either aperture");
  check(comb_is(h, 10, 110, 16, 2) && comb_lanes(h, 10, 0, 0xB, 0),
        "combiner held: beat 110 keeps the data stored first");
  check(apz_m_comb_late(h, 0) == 3 && apz_m_comb_absent(h, 0) == 9 && apz_m_comb_absent(h, 1) == 11,
        "combiner held: events");
  check(apz_m_comb_case(h, APZ_COMB_LATE_OUTSIDE) == 1 &&
            apz_m_comb_case(h, APZ_COMB_LATE_BEFORE) == 1 &&
            apz_m_comb_case(h, APZ_COMB_LATE_HELD) == 1,
        "combiner held: cases");
  apz_m_comb_free(h);
}

/* late beats 4, 3 and 1 cycles before a two-cycle reset at latency 4 */
static void test_comb_reset_late(void) {
  int h = apz_m_comb_new(1, 4);
  static const int numbers[10] = {0, 1, 2, 3, 4, 5, 5, 5, 6, 6};
  int i;
  int ok = 1;
  for (i = 0; i < 10; i++) {
    comb_beat(h, i, 0, (uint64_t)i, numbers[i], 0);
  }
  apz_m_comb_reset(h, 10);
  apz_m_comb_reset(h, 11);
  comb_beat(h, 12, 0, 0x77, 200, 0);
  apz_m_comb_run(h, 30);
  check(apz_m_comb_outputs(h) == 7, "combiner reset late: seven beats");
  for (i = 0; i < 6; i++) {
    ok &= comb_is(h, i, i, 4 + i, 0);
  }
  check(ok && comb_is(h, 6, 200, 16, 0) && comb_lanes(h, 6, 0, 0x77, 0),
        "combiner reset late: beat 6 dropped, new timebase after the reset");
  check(apz_m_comb_late(h, 0) == 1, "combiner reset late: only the beat 4 cycles before counts");
  check(apz_m_comb_case(h, APZ_COMB_LATE_DROPPED) == 2 &&
            apz_m_comb_case(h, APZ_COMB_LATE_OLD) == 3 && apz_m_comb_case(h, APZ_COMB_DROPPED) == 1,
        "combiner reset late: cases");
  apz_m_comb_free(h);
}

int main(void) {
  test_handles();
  test_labels();
  test_marker();
  test_lut();
  test_qpp();
  test_crc();
  test_encoder(4, 0);
  test_encoder(5, 1);
  test_encoder(6, 0);
  test_encoder(7, 1);
  test_pstat();
  test_worked_example();
  test_release_metric();
  test_whole_symbol_spans();
  test_saturation();
  test_recurrences();
  test_schedule();
  test_decode();
  test_capture(4, 0);
  test_capture(7, 1);
  test_capture_ap();
  test_channel_ap();
  test_combining();
  test_comb_shift();
  test_comb_wrap();
  test_comb_silent();
  test_comb_window();
  test_comb_start();
  test_comb_restart();
  test_comb_undelayed();
  test_comb_held();
  test_comb_reset_late();
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
