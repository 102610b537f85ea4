#include <stdio.h>
#include <stdlib.h>

#include "apz_model.h"

#define M_LOG2 4
#define BEAT_BYTES 8

static void usage(void) {
  fprintf(stderr,
          "usage: apz_gate_vectors DIR FRAMES SEED PULSE SCALE ERASE LIMIT EARLY "
          "NZ_MAX LLR_W SM_W N_OUTER WIN_LEN\n");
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

int main(int argc, char **argv) {
  int arg[13];
  int frames, seed, pulse, scale, erase, limit, early;
  int nz_max, llr_w, sm_w, n_outer, win_len;
  FILE *user;
  FILE *expect;

  if (argc != 14) usage();
  for (int i = 0; i < 12; i++) arg[i] = atoi(argv[i + 2]);
  frames = arg[0];
  seed = arg[1];
  pulse = arg[2];
  scale = arg[3];
  erase = arg[4];
  limit = arg[5];
  early = arg[6];
  nz_max = arg[7];
  llr_w = arg[8];
  sm_w = arg[9];
  n_outer = arg[10];
  win_len = arg[11];
  if (frames < 1) usage();

  user = open_file(argv[1], "user.hex");
  expect = open_file(argv[1], "expect.hex");

  // build parameters as PARAMS reads them
  fprintf(expect, "%08x\n",
          (unsigned)((win_len << 24) | (n_outer << 16) | (sm_w << 8) | (llr_w << 4) | nz_max));

  for (int f = 0; f < frames; f++) {
    int h = apz_m_new(M_LOG2, 0, nz_max, llr_w, sm_w, n_outer, win_len);
    int bytes, beats, iters, crc, ovf, wrong;

    if (h < 0) {
      fprintf(stderr, "apz_gate_vectors: the model has no context for these parameters\n");
      return 1;
    }
    apz_m_data_random(h, seed + f);
    apz_m_encode(h);
    apz_m_channel_clean(h, pulse);
    apz_m_dec_init(h, scale, erase);
    iters = apz_m_decode(h, limit, early);
    crc = apz_m_crc_ok(h, 2 * iters) != 0;
    ovf = apz_m_cs_ovf_count(h);

    // a clean frame must decode to its own bytes, or the testbench would expect a failure
    bytes = apz_m_data_bytes(h);
    wrong = 0;
    for (int i = 0; i < bytes; i++) {
      int decided = 0;
      for (int b = 0; b < 8; b++) decided |= apz_m_dec_bit(h, 2 * iters, 8 * i + b) << (7 - b);
      if (decided != apz_m_data_byte(h, i)) wrong++;
    }
    if (!crc || ovf != 0 || wrong != 0) {
      fprintf(stderr, "apz_gate_vectors: clean frame %d does not decode in the model "
              "(crc %d, overflow %d, %d bytes wrong)\n", f, crc, ovf, wrong);
      return 1;
    }

    // user beats, byte k of a beat in bits 8k+7..8k, zero past the frame
    beats = (bytes + BEAT_BYTES - 1) / BEAT_BYTES;
    for (int n = 0; n < beats; n++) {
      unsigned long long word = 0;
      for (int k = BEAT_BYTES - 1; k >= 0; k--) {
        int i = n * BEAT_BYTES + k;
        word = (word << 8) | (unsigned)(i < bytes ? apz_m_data_byte(h, i) : 0);
      }
      fprintf(user, "%016llx\n", word);
    }

    // iterations used, crc result and overflowed symbols of the frame
    fprintf(expect, "%08x\n", (unsigned)((ovf << 16) | (crc << 8) | iters));
    printf("apz_gate_vectors: frame %d, %d bytes, %d iterations, crc %s\n", f, bytes, iters,
           crc ? "good" : "failed");
    apz_m_free(h);
  }

  fclose(user);
  fclose(expect);
  return 0;
}
