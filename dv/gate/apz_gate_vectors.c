#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "apz_model.h"

#define BEAT_BYTES 8
#define LANES 16
#define MAX_FRAMES 7
#define SEED_TRIES 8
#define JOB_ID 0x5A
// aperture inputs of the shipped build, the only one taken to gate level
#define N_APERTURE 4

/*
 * Frame kinds of a plan, one letter a frame:
 *   c  clean, decoded at the first iteration
 *   n  through the Poisson channel, decoded with a passing CRC after at least three iterations
 *   f  through the channel at the weak signal, failing its CRC at the iteration limit
 *   o  as n, with every slot of one symbol firing, so the symbol overflows
 */
struct gate_case {
  const char *name;
  int slot_input;
  int m_log2;
  int rate23;
  int limit;
  const char *plan;
  int pulse;
  int ks_milli;
  int kb_milli;
  int weak_ks_milli;
  int burst_ppm;
  int burst_slots;
};

// the clean cases keep the job settings of the reset values (scale 16, erasure metric 40)
static const struct gate_case cases[] = {
    {"clean", 0, 4, 0, 8, "ccc", 2, 0, 0, 0, 0, 0},
    {"noisy", 1, 4, 0, 8, "nfon", 2, 1200, 10, 900, 0, 0},
    {"m64", 1, 6, 1, 8, "nn", 2, 2500, 1, 0, 400, 24},
    {"m32", 0, 5, 1, 8, "cc", 2, 0, 0, 0, 0, 0},
};

static void usage(void) {
  fprintf(stderr, "usage: apz_gate_vectors DIR CASE SEED NZ_MAX LLR_W SM_W N_OUTER WIN_LEN\n");
  fprintf(stderr, "cases:");
  for (size_t i = 0; i < sizeof cases / sizeof cases[0]; i++) fprintf(stderr, " %s", cases[i].name);
  fprintf(stderr, "\n");
  exit(2);
}

static FILE *open_file(const char *dir, const char *name) {
  char path[1024];
  FILE *file;
  snprintf(path, sizeof path, "%s/%s", dir, name);
  file = fopen(path, "w");
  if (!file) {
    fprintf(stderr, "apz_gate_vectors: cannot write %s\n", path);
    exit(1);
  }
  return file;
}

// every slot of symbol k fires, at least once
static void overflow_symbol(int h, int m_log2, int k) {
  int order = 1 << m_log2;
  int symbol_beats = order / LANES;
  int first = apz_m_marker_beats(h) + k * symbol_beats;
  for (int slot = 0; slot < order; slot++) {
    int beat = first + slot / LANES;
    int lane = slot % LANES;
    if (apz_m_rx_count(h, beat, lane) == 0) apz_m_set_rx(h, beat, lane, 1, 0);
  }
}

// marker beats as sent, so that sync locks on every frame
static void clean_marker(int h, int pulse) {
  for (int beat = 0; beat < apz_m_marker_beats(h); beat++) {
    for (int lane = 0; lane < LANES; lane++)
      apz_m_set_rx(h, beat, lane, apz_m_tx_count(h, beat, lane, pulse), 0);
  }
}

struct frame_result {
  int iters;
  int crc;
  int ovf;
  int wrong;
};

static struct frame_result decode(int h, const struct gate_case *c, int scale, int erase) {
  struct frame_result r;
  int bytes = apz_m_data_bytes(h);
  apz_m_dec_init(h, scale, erase);
  r.iters = apz_m_decode(h, c->limit, 1);
  r.crc = apz_m_crc_ok(h, 2 * r.iters) != 0;
  r.ovf = apz_m_cs_ovf_count(h);
  r.wrong = 0;
  for (int i = 0; i < bytes; i++) {
    int decided = 0;
    for (int b = 0; b < 8; b++) decided |= apz_m_dec_bit(h, 2 * r.iters, 8 * i + b) << (7 - b);
    if (decided != apz_m_data_byte(h, i)) r.wrong++;
  }
  return r;
}

static int wanted(char kind, const struct gate_case *c, struct frame_result r) {
  switch (kind) {
    case 'c':
      return r.crc && r.iters == 1 && r.ovf == 0 && r.wrong == 0;
    case 'n':
      return r.crc && r.iters >= 3 && r.ovf == 0 && r.wrong == 0;
    case 'f':
      return !r.crc && r.iters == c->limit && r.ovf == 0;
    case 'o':
      return r.crc && r.iters >= 3 && r.ovf == 1 && r.wrong == 0;
    default:
      return 0;
  }
}

// 64-bit beats of bytes, byte k of a beat in bits 8k+7..8k, zero past the frame
static void write_bytes(FILE *file, const unsigned char *bytes, int count) {
  for (int n = 0; n < (count + BEAT_BYTES - 1) / BEAT_BYTES; n++) {
    unsigned long long word = 0;
    for (int k = BEAT_BYTES - 1; k >= 0; k--) {
      int i = n * BEAT_BYTES + k;
      word = (word << 8) | (i < count ? bytes[i] : 0);
    }
    fprintf(file, "%016llx\n", word);
  }
}

int main(int argc, char **argv) {
  const struct gate_case *c = NULL;
  int seed, nz_max, llr_w, sm_w, n_outer, win_len;
  int frames, scale, erase, frame_beats, frame_bytes, input_words, iters_total;
  unsigned setting[MAX_FRAMES];
  unsigned char *data;
  FILE *input;
  FILE *decided;
  FILE *setup;

  if (argc != 9) usage();
  for (size_t i = 0; i < sizeof cases / sizeof cases[0]; i++)
    if (strcmp(argv[2], cases[i].name) == 0) c = &cases[i];
  if (!c) usage();
  seed = atoi(argv[3]);
  nz_max = atoi(argv[4]);
  llr_w = atoi(argv[5]);
  sm_w = atoi(argv[6]);
  n_outer = atoi(argv[7]);
  win_len = atoi(argv[8]);
  frames = (int)strlen(c->plan);
  if (frames < 2 || frames > MAX_FRAMES) {
    fprintf(stderr, "apz_gate_vectors: case %s has %d frames, 2 to %d are allowed\n", c->name,
            frames, MAX_FRAMES);
    return 1;
  }
  scale = c->ks_milli ? apz_m_nominal_scale(c->ks_milli, c->kb_milli) : 16;
  erase = c->ks_milli ? apz_m_nominal_erase(c->ks_milli) : 40;

  input = open_file(argv[1], "input.hex");
  decided = open_file(argv[1], "decided.hex");
  frame_beats = 0;
  frame_bytes = 0;
  input_words = 0;
  iters_total = 0;

  for (int f = 0; f < frames; f++) {
    char kind = c->plan[f];
    int h = -1;
    int frame_seed = 0;
    int ks = kind == 'f' ? c->weak_ks_milli : c->ks_milli;
    struct frame_result r = {0, 0, 0, 0};

    // the first of the seeds seed + f + 100 t that gives the frame its kind
    for (int t = 0; t < SEED_TRIES; t++) {
      frame_seed = seed + f + 100 * t;
      h = apz_m_new(c->m_log2, c->rate23, nz_max, llr_w, sm_w, n_outer, win_len);
      if (h < 0) {
        fprintf(stderr, "apz_gate_vectors: the model has no context for these parameters\n");
        return 1;
      }
      apz_m_data_random(h, frame_seed);
      apz_m_encode(h);
      if (kind == 'c') {
        apz_m_channel_clean(h, c->pulse);
      } else {
        apz_m_channel(h, frame_seed * 7 + 3, ks, c->kb_milli, c->burst_ppm, c->burst_slots);
        clean_marker(h, c->pulse);
        if (kind == 'o') overflow_symbol(h, c->m_log2, apz_m_symbols(h) / 2);
      }
      r = decode(h, c, scale, erase);
      if (wanted(kind, c, r)) break;
      apz_m_free(h);
      h = -1;
    }
    if (h < 0) {
      fprintf(stderr, "apz_gate_vectors: case %s frame %d: no seed from %d gives kind %c\n",
              c->name, f, seed + f, kind);
      return 1;
    }

    frame_beats = apz_m_frame_beats(h);
    frame_bytes = apz_m_data_bytes(h);
    data = malloc((size_t)frame_bytes);
    if (!data) return 1;

    // the user frame for the encoder, or the received slot stream
    if (c->slot_input) {
      for (int beat = 0; beat < frame_beats; beat++) {
        unsigned long long word = 0;
        unsigned erased = 0;
        for (int lane = LANES - 1; lane >= 0; lane--) {
          word = (word << 4) | (unsigned)apz_m_rx_count(h, beat, lane);
          erased = (erased << 1) | (unsigned)apz_m_rx_erased(h, beat, lane);
        }
        fprintf(input, "%04x%016llx\n", erased, word);
      }
      input_words += frame_beats;
    } else {
      for (int i = 0; i < frame_bytes; i++) data[i] = (unsigned char)apz_m_data_byte(h, i);
      write_bytes(input, data, frame_bytes);
      input_words += (frame_bytes + BEAT_BYTES - 1) / BEAT_BYTES;
    }

    // decisions of the last outer pass, which the ring entry must hold
    for (int i = 0; i < frame_bytes; i++) {
      int byte = 0;
      for (int b = 0; b < 8; b++) byte |= apz_m_dec_bit(h, 2 * r.iters, 8 * i + b) << (7 - b);
      data[i] = (unsigned char)byte;
    }
    write_bytes(decided, data, frame_bytes);
    free(data);

    setting[f] = (unsigned)((r.ovf << 16) | (r.crc << 8) | r.iters);
    iters_total += r.iters;
    printf("apz_gate_vectors: %s frame %d (%c), seed %d, %d bytes, %d iterations, crc %s, "
           "%d overflowed, %d bytes differ from the user frame\n",
           c->name, f, kind, frame_seed, frame_bytes, r.iters, r.crc ? "good" : "failed", r.ovf,
           r.wrong);
    apz_m_free(h);
  }
  fclose(input);
  fclose(decided);

  // build parameters as PARAMS reads them, then the job, the sizes and the frame results
  setup = open_file(argv[1], "setup.hex");
  fprintf(setup, "%08x\n",
          (unsigned)((win_len << 24) | (n_outer << 16) | (N_APERTURE << 12) | (sm_w << 8) |
                     (llr_w << 4) | nz_max));
  fprintf(setup, "%08x\n",
          (unsigned)((JOB_ID << 24) | (c->limit << 8) | (1 << 5) | (c->rate23 << 4) |
                     (c->m_log2 - 4)));
  fprintf(setup, "%08x\n", (unsigned)((erase << 16) | scale));
  fprintf(setup, "%08x\n", (unsigned)((c->slot_input << 31) | (c->pulse << 16) | frames));
  fprintf(setup, "%08x\n", (unsigned)frame_beats);
  fprintf(setup, "%08x\n", (unsigned)frame_bytes);
  fprintf(setup, "%08x\n", (unsigned)input_words);
  // a generous bound: every frame period, two more for sync, and 8,000 cycles an iteration
  fprintf(setup, "%08x\n", (unsigned)((frames + 3) * frame_beats + 8000 * iters_total));
  for (int f = 0; f < frames; f++) fprintf(setup, "%08x\n", setting[f]);
  fclose(setup);
  return 0;
}
