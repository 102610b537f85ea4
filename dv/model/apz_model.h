#ifndef APZ_MODEL_H
#define APZ_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/*
 * Every LLR and metric is an integer in units of 1/8. A context is named by a
 * small handle. Out-of-range arguments and reads of results that were never
 * computed stop the simulation with a message on stderr.
 */

/* contexts */
int apz_m_new(int m_log2, int rate23, int nz_max, int llr_w, int sm_w, int n_outer, int win_len);
void apz_m_free(int h);

/* frame data and encoder */
int apz_m_data_bytes(int h);
void apz_m_data_random(int h, int seed);
void apz_m_set_data_byte(int h, int idx, int val);
int apz_m_data_byte(int h, int idx);
void apz_m_encode(int h);
int apz_m_info_bit(int h, int t);
int apz_m_coded_bit(int h, int x);
int apz_m_inner_bit(int h, int y);
int apz_m_sym_slot(int h, int k);
int apz_m_frame_beats(int h);
int apz_m_tx_count(int h, int beat, int lane, int pulse);

/*
 * Every context holds a received stream for each of four apertures. The
 * functions without _ap act on aperture 0. An aperture outside the enable
 * mask (default 1) reads as erased with count 0 everywhere, and so does an
 * enabled aperture that was never drawn or set, apart from aperture 0.
 *
 * Beat 0 is the first marker beat. A burst starts in a beat with probability
 * burst_ppm / 1e6 at a uniformly drawn lane and erases burst_slots slots from
 * there, across beats. A detection (a count of 1 or more in a slot that is not
 * erased) erases the next dead_slots slots of its aperture, across beats.
 * Erased slots keep their drawn counts. Aperture a draws from the 64-bit seed
 * seed + 2^32 a, and the erasures never change the draws, so aperture 0 with
 * dead time 0 draws exactly what apz_m_channel draws. A draw records its
 * rates for the floating-point decoder.
 */
void apz_m_ap_enable(int h, int mask);
int apz_m_ap_enabled(int h);
void apz_m_channel(int h, int seed, int ks_milli, int kb_milli, int burst_ppm, int burst_slots);
void apz_m_channel_ap(int h, int a, int seed, int ks_milli, int kb_milli, int burst_ppm,
                      int burst_slots, int dead_slots);
void apz_m_channel_ap_micro(int h, int a, int seed, int ks_micro, int kb_micro, int burst_ppm,
                            int burst_slots, int dead_slots);
void apz_m_set_rates_ap(int h, int a, int ks_milli, int kb_milli);
void apz_m_channel_clean(int h, int pulse);
void apz_m_set_rx(int h, int beat, int lane, int count, int erased);
void apz_m_set_rx_ap(int h, int a, int beat, int lane, int count, int erased);
int apz_m_rx_count(int h, int beat, int lane);
int apz_m_rx_erased(int h, int beat, int lane);
int apz_m_rx_count_ap(int h, int a, int beat, int lane);
int apz_m_rx_erased_ap(int h, int a, int beat, int lane);

/* job of each aperture: SCALE_a and E_a, 0 until set */
void apz_m_set_job_ap(int h, int a, int scale, int erase);
int apz_m_job_scale_ap(int h, int a);
int apz_m_job_erase_ap(int h, int a);

/* partial statistics with the job's SCALE_a; a span over the whole symbol is dropped */
void apz_m_compress(int h);
int apz_m_cs_pair_slot(int h, int k, int n);
int apz_m_cs_pair_metric(int h, int k, int n);
int apz_m_cs_span_valid(int h, int k);
int apz_m_cs_span_first(int h, int k);
int apz_m_cs_span_last(int h, int k);
int apz_m_cs_span_valid_ap(int h, int k, int a);
int apz_m_cs_span_first_ap(int h, int k, int a);
int apz_m_cs_span_last_ap(int h, int k, int a);
int apz_m_cs_overflow(int h, int k);
int apz_m_cs_ovf_count(int h);

/*
 * Bit-exact fixed-point decoder, pass p = 1, 2, ..., odd p inner, even p
 * outer. apz_m_dec_init compresses the received stream again and
 * apz_m_decode restarts from pass 1. The alpha of a boundary is the value the
 * forward recursion reached there (at a segment start, the one the previous
 * segment computed, which the next pass starts from). The beta of a boundary
 * is the value the backward recursion of its window reached there. Both read
 * the known or unknown initial value at the trellis ends. apz_m_dec_init_ap
 * takes every aperture's job, and apz_m_dec_init sets aperture 0's first.
 */
void apz_m_dec_init(int h, int scale, int erase);
void apz_m_dec_init_ap(int h);
int apz_m_dec_pass(int h);
int apz_m_ext(int h, int p, int y);
int apz_m_dec_bit(int h, int p, int t);
int apz_m_crc_ok(int h, int p);
int apz_m_decode(int h, int iter_limit, int early_stop);
void apz_m_ext_pass(int h, int p, char *ext);
int apz_m_decodes(void);
int apz_m_dbg_inner_alpha(int h, int p, int k);
int apz_m_dbg_inner_beta(int h, int p, int k);
int apz_m_dbg_outer_alpha(int h, int p, int t, int s);
int apz_m_dbg_outer_beta(int h, int p, int t, int s);

/*
 * Codewords as the ingest forwards them: the beats after the marker, in
 * order. Every beat is given for aperture 0 first, which opens it, and then
 * for any of apertures 1 to 3; an aperture not given reads as erased with
 * count 0. apz_m_capture_decoder_ap returns a decoder context with all four
 * apertures enabled and initialized with the job's scales and erasure
 * metrics, or -1 when the beats do not make a whole codeword of that order.
 * apz_m_capture_decoder gives apertures 1 to 3 a job of 0.
 */
int apz_m_capture_new(void);
void apz_m_capture_free(int id);
void apz_m_capture_beat(int id, long long data, int erased);
void apz_m_capture_beat_ap(int id, int a, long long data, int erased);
int apz_m_capture_beats(int id);
int apz_m_capture_decoder(int id, int m_log2, int rate23, int nz_max, int llr_w, int sm_w,
                          int n_outer, int win_len, int scale, int erase);
int apz_m_capture_decoder_ap(int id, int m_log2, int rate23, int nz_max, int llr_w, int sm_w,
                             int n_outer, int win_len, int scale0, int erase0, int scale1,
                             int erase1, int scale2, int erase2, int scale3, int erase3);

/*
 * Floating-point log-MAP decoder from the full received counts of the enabled
 * apertures, each with the rates of its last draw or apz_m_set_rates_ap.
 * apz_m_decode_float sets aperture 0's rates first.
 */
int apz_m_decode_float(int h, int ks_milli, int kb_milli, int iter_limit, int early_stop);
int apz_m_decode_float_ap(int h, int iter_limit, int early_stop);
int apz_m_float_dec_bit(int h, int t);

/* tables and helpers */
int apz_m_qpp(int x);
int apz_m_label(int m_log2, int slot);
int apz_m_marker_slot(int m_log2, int j);
int apz_m_maxstar(int a, int b);
int apz_m_crc_ok_bits(int h);

/* sizes, error counts and nominal job settings */
int apz_m_info_bits(int h);
int apz_m_symbols(int h);
int apz_m_marker_beats(int h);
int apz_m_dec_passes(int h);
int apz_m_dec_last_crc(int h);
int apz_m_dec_bit_errors(int h, int p);
int apz_m_float_crc_ok(int h);
int apz_m_float_bit_errors(int h);
int apz_m_ch_metric(int h, int k, int slot);
int apz_m_nominal_scale(int ks_milli, int kb_milli);
int apz_m_nominal_erase(int ks_milli);
int apz_m_slot_of_label(int m_log2, int label);

/*
 * Aperture combiner. Beats are given in acceptance order with their cycle and
 * TUSER (erasure mask in bits 15:0, beat number in bits 31:16), and
 * apz_m_comb_run handles every cycle up to the one given. A restart (AP_CTRL
 * write) and every cycle of datapath reset latch the settings of
 * apz_m_comb_config. A reset also drops the combined beats that are not yet on
 * the output and the late events of the beats taken in the latency - 1 cycles
 * before it. Combined beats are listed in order with
 * the cycle in which they are on the output. The case counts tell which rules
 * the beats have met.
 */
#define APZ_COMB_APERTURES 4

enum apz_comb_case {
  APZ_COMB_STORED,
  APZ_COMB_LATE_OLD,
  APZ_COMB_LATE_BEFORE,
  APZ_COMB_LATE_OUTSIDE,
  APZ_COMB_LATE_HELD,
  APZ_COMB_IGNORED,
  APZ_COMB_COMPLETE,
  APZ_COMB_SHOWN_NONE,
  APZ_COMB_FORCED,
  APZ_COMB_FORCED_SILENT,
  APZ_COMB_LIMIT_COMPLETE,
  APZ_COMB_SHIFT,
  APZ_COMB_SHIFT_MISSING,
  APZ_COMB_WRAP,
  APZ_COMB_JUMP,
  APZ_COMB_JOINT_START,
  APZ_COMB_RUN,
  APZ_COMB_LEAD_LIMIT,
  APZ_COMB_WINDOW_EDGE,
  APZ_COMB_BACKLOG,
  APZ_COMB_RESTART,
  APZ_COMB_RESET,
  APZ_COMB_FIRST_AFTER,
  APZ_COMB_ACROSS_RESTART,
  APZ_COMB_DROPPED,
  APZ_COMB_LATE_DROPPED,
  APZ_COMB_RUN_CUT,
  APZ_COMB_CASES
};

int apz_m_comb_new(int n_aperture, int latency);
void apz_m_comb_free(int h);
void apz_m_comb_config(int h, int aperture, int enable, int delay);
void apz_m_comb_restart(int h, int cycle);
void apz_m_comb_reset(int h, int cycle);
void apz_m_comb_beat(int h, int cycle, int aperture, long long data, int user);
void apz_m_comb_run(int h, int cycle);
int apz_m_comb_outputs(int h);
int apz_m_comb_out_cycle(int h, int index);
int apz_m_comb_out_number(int h, int index);
long long apz_m_comb_out_data(int h, int index, int aperture);
int apz_m_comb_out_erased(int h, int index, int aperture);
int apz_m_comb_out_absent(int h, int index);
int apz_m_comb_out_run(int h, int index);
long long apz_m_comb_late(int h, int aperture);
long long apz_m_comb_absent(int h, int aperture);
long long apz_m_comb_absent_runs(int h, int aperture);
int apz_m_comb_next(int h, int *number);
int apz_m_comb_last(int h, int aperture, int *number);
long long apz_m_comb_case(int h, int which);
int apz_m_comb_cases(void);
const char *apz_m_comb_case_name(int which);

#ifdef __cplusplus
}
#endif

#endif
