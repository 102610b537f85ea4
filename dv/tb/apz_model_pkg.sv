package apz_model_pkg;

  localparam int MODEL_CODED_BITS = 15120;

  // contexts
  import "DPI-C" function int apz_m_new(
    input int m_log2,
    input int rate23,
    input int nz_max,
    input int llr_w,
    input int sm_w,
    input int n_outer,
    input int win_len
  );
  import "DPI-C" function void apz_m_free(input int h);

  // frame data and encoder
  import "DPI-C" function int apz_m_data_bytes(input int h);
  import "DPI-C" function void apz_m_data_random(
    input int h,
    input int seed
  );
  import "DPI-C" function void apz_m_set_data_byte(
    input int h,
    input int idx,
    input int val
  );
  import "DPI-C" function int apz_m_data_byte(
    input int h,
    input int idx
  );
  import "DPI-C" function void apz_m_encode(input int h);
  import "DPI-C" function int apz_m_info_bit(
    input int h,
    input int t
  );
  import "DPI-C" function int apz_m_coded_bit(
    input int h,
    input int x
  );
  import "DPI-C" function int apz_m_inner_bit(
    input int h,
    input int y
  );
  import "DPI-C" function int apz_m_sym_slot(
    input int h,
    input int k
  );
  import "DPI-C" function int apz_m_frame_beats(input int h);
  import "DPI-C" function int apz_m_tx_count(
    input int h,
    input int beat,
    input int lane,
    input int pulse
  );

  // channel
  import "DPI-C" function void apz_m_channel(
    input int h,
    input int seed,
    input int ks_milli,
    input int kb_milli,
    input int burst_ppm,
    input int burst_slots
  );
  import "DPI-C" function void apz_m_channel_clean(
    input int h,
    input int pulse
  );
  import "DPI-C" function void apz_m_set_rx(
    input int h,
    input int beat,
    input int lane,
    input int count,
    input int erased
  );
  import "DPI-C" function int apz_m_rx_count(
    input int h,
    input int beat,
    input int lane
  );
  import "DPI-C" function int apz_m_rx_erased(
    input int h,
    input int beat,
    input int lane
  );

  // apertures, aperture 0 alone by default
  import "DPI-C" function void apz_m_ap_enable(
    input int h,
    input int mask
  );
  import "DPI-C" function int apz_m_ap_enabled(input int h);
  import "DPI-C" function void apz_m_channel_ap(
    input int h,
    input int a,
    input int seed,
    input int ks_milli,
    input int kb_milli,
    input int burst_ppm,
    input int burst_slots,
    input int dead_slots
  );
  import "DPI-C" function void apz_m_channel_ap_micro(
    input int h,
    input int a,
    input int seed,
    input int ks_micro,
    input int kb_micro,
    input int burst_ppm,
    input int burst_slots,
    input int dead_slots
  );
  import "DPI-C" function void apz_m_set_rates_ap(
    input int h,
    input int a,
    input int ks_milli,
    input int kb_milli
  );
  import "DPI-C" function void apz_m_set_rx_ap(
    input int h,
    input int a,
    input int beat,
    input int lane,
    input int count,
    input int erased
  );
  import "DPI-C" function int apz_m_rx_count_ap(
    input int h,
    input int a,
    input int beat,
    input int lane
  );
  import "DPI-C" function int apz_m_rx_erased_ap(
    input int h,
    input int a,
    input int beat,
    input int lane
  );

  // job of each aperture
  import "DPI-C" function void apz_m_set_job_ap(
    input int h,
    input int a,
    input int scale,
    input int erase
  );
  import "DPI-C" function int apz_m_job_scale_ap(
    input int h,
    input int a
  );
  import "DPI-C" function int apz_m_job_erase_ap(
    input int h,
    input int a
  );

  // partial statistics
  import "DPI-C" function void apz_m_compress(input int h);
  import "DPI-C" function int apz_m_cs_pair_slot(
    input int h,
    input int k,
    input int n
  );
  import "DPI-C" function int apz_m_cs_pair_metric(
    input int h,
    input int k,
    input int n
  );
  import "DPI-C" function int apz_m_cs_span_valid(
    input int h,
    input int k
  );
  import "DPI-C" function int apz_m_cs_span_first(
    input int h,
    input int k
  );
  import "DPI-C" function int apz_m_cs_span_last(
    input int h,
    input int k
  );
  import "DPI-C" function int apz_m_cs_span_valid_ap(
    input int h,
    input int k,
    input int a
  );
  import "DPI-C" function int apz_m_cs_span_first_ap(
    input int h,
    input int k,
    input int a
  );
  import "DPI-C" function int apz_m_cs_span_last_ap(
    input int h,
    input int k,
    input int a
  );
  import "DPI-C" function int apz_m_cs_overflow(
    input int h,
    input int k
  );
  import "DPI-C" function int apz_m_cs_ovf_count(input int h);

  // bit-exact fixed-point decoder, odd passes inner
  import "DPI-C" function void apz_m_dec_init(
    input int h,
    input int scale,
    input int erase
  );
  import "DPI-C" function void apz_m_dec_init_ap(input int h);
  import "DPI-C" function int apz_m_dec_pass(input int h);
  import "DPI-C" function int apz_m_ext(
    input int h,
    input int p,
    input int y
  );
  import "DPI-C" function int apz_m_dec_bit(
    input int h,
    input int p,
    input int t
  );
  import "DPI-C" function int apz_m_crc_ok(
    input int h,
    input int p
  );
  import "DPI-C" function int apz_m_decode(
    input int h,
    input int iter_limit,
    input int early_stop
  );
  import "DPI-C" function void apz_m_ext_pass(
    input int h,
    input int p,
    output byte ext[MODEL_CODED_BITS]
  );
  import "DPI-C" function int apz_m_decodes();
  import "DPI-C" function int apz_m_dbg_inner_alpha(
    input int h,
    input int p,
    input int k
  );
  import "DPI-C" function int apz_m_dbg_inner_beta(
    input int h,
    input int p,
    input int k
  );
  import "DPI-C" function int apz_m_dbg_outer_alpha(
    input int h,
    input int p,
    input int t,
    input int s
  );
  import "DPI-C" function int apz_m_dbg_outer_beta(
    input int h,
    input int p,
    input int t,
    input int s
  );

  // codewords captured behind the sync
  import "DPI-C" function int apz_m_capture_new();
  import "DPI-C" function void apz_m_capture_free(input int id);
  import "DPI-C" function void apz_m_capture_beat(
    input int id,
    input longint data,
    input int erased
  );
  import "DPI-C" function void apz_m_capture_beat_ap(
    input int id,
    input int a,
    input longint data,
    input int erased
  );
  import "DPI-C" function int apz_m_capture_beats(input int id);
  import "DPI-C" function int apz_m_capture_decoder(
    input int id,
    input int m_log2,
    input int rate23,
    input int nz_max,
    input int llr_w,
    input int sm_w,
    input int n_outer,
    input int win_len,
    input int scale,
    input int erase
  );
  import "DPI-C" function int apz_m_capture_decoder_ap(
    input int id,
    input int m_log2,
    input int rate23,
    input int nz_max,
    input int llr_w,
    input int sm_w,
    input int n_outer,
    input int win_len,
    input int scale0,
    input int erase0,
    input int scale1,
    input int erase1,
    input int scale2,
    input int erase2,
    input int scale3,
    input int erase3
  );

  // floating-point log-MAP decoder
  import "DPI-C" function int apz_m_decode_float(
    input int h,
    input int ks_milli,
    input int kb_milli,
    input int iter_limit,
    input int early_stop
  );
  import "DPI-C" function int apz_m_decode_float_ap(
    input int h,
    input int iter_limit,
    input int early_stop
  );
  import "DPI-C" function int apz_m_float_dec_bit(
    input int h,
    input int t
  );

  // tables and helpers
  import "DPI-C" function int apz_m_qpp(input int x);
  import "DPI-C" function int apz_m_label(
    input int m_log2,
    input int slot
  );
  import "DPI-C" function int apz_m_marker_slot(
    input int m_log2,
    input int j
  );
  import "DPI-C" function int apz_m_maxstar(
    input int a,
    input int b
  );
  import "DPI-C" function int apz_m_crc_ok_bits(input int h);

  // sizes, error counts and nominal settings
  import "DPI-C" function int apz_m_info_bits(input int h);
  import "DPI-C" function int apz_m_symbols(input int h);
  import "DPI-C" function int apz_m_marker_beats(input int h);
  import "DPI-C" function int apz_m_dec_passes(input int h);
  import "DPI-C" function int apz_m_dec_last_crc(input int h);
  import "DPI-C" function int apz_m_dec_bit_errors(
    input int h,
    input int p
  );
  import "DPI-C" function int apz_m_float_crc_ok(input int h);
  import "DPI-C" function int apz_m_float_bit_errors(input int h);
  import "DPI-C" function int apz_m_ch_metric(
    input int h,
    input int k,
    input int slot
  );
  import "DPI-C" function int apz_m_nominal_scale(
    input int ks_milli,
    input int kb_milli
  );
  import "DPI-C" function int apz_m_nominal_erase(input int ks_milli);
  import "DPI-C" function int apz_m_slot_of_label(
    input int m_log2,
    input int label
  );

  // aperture combiner, cases in the order of the model's enum apz_comb_case
  typedef enum int {
    COMB_STORED,
    COMB_LATE_OLD,
    COMB_LATE_BEFORE,
    COMB_LATE_OUTSIDE,
    COMB_LATE_HELD,
    COMB_IGNORED,
    COMB_COMPLETE,
    COMB_SHOWN_NONE,
    COMB_FORCED,
    COMB_FORCED_SILENT,
    COMB_LIMIT_COMPLETE,
    COMB_SHIFT,
    COMB_SHIFT_MISSING,
    COMB_WRAP,
    COMB_JUMP,
    COMB_JOINT_START,
    COMB_RUN,
    COMB_LEAD_LIMIT,
    COMB_WINDOW_EDGE,
    COMB_BACKLOG,
    COMB_RESTART,
    COMB_RESET,
    COMB_FIRST_AFTER,
    COMB_ACROSS_RESTART,
    COMB_DROPPED,
    COMB_LATE_DROPPED,
    COMB_RUN_CUT,
    COMB_CASES
  } comb_case_e;

  import "DPI-C" function int apz_m_comb_new(
    input int n_aperture,
    input int latency
  );
  import "DPI-C" function void apz_m_comb_free(input int h);
  import "DPI-C" function void apz_m_comb_config(
    input int h,
    input int aperture,
    input int enable,
    input int delay
  );
  import "DPI-C" function void apz_m_comb_restart(
    input int h,
    input int cycle
  );
  import "DPI-C" function void apz_m_comb_reset(
    input int h,
    input int cycle
  );
  import "DPI-C" function void apz_m_comb_beat(
    input int h,
    input int cycle,
    input int aperture,
    input longint data,
    input int user
  );
  import "DPI-C" function void apz_m_comb_run(
    input int h,
    input int cycle
  );
  import "DPI-C" function int apz_m_comb_outputs(input int h);
  import "DPI-C" function int apz_m_comb_out_cycle(
    input int h,
    input int index
  );
  import "DPI-C" function int apz_m_comb_out_number(
    input int h,
    input int index
  );
  import "DPI-C" function longint apz_m_comb_out_data(
    input int h,
    input int index,
    input int aperture
  );
  import "DPI-C" function int apz_m_comb_out_erased(
    input int h,
    input int index,
    input int aperture
  );
  import "DPI-C" function int apz_m_comb_out_absent(
    input int h,
    input int index
  );
  import "DPI-C" function int apz_m_comb_out_run(
    input int h,
    input int index
  );
  import "DPI-C" function longint apz_m_comb_late(
    input int h,
    input int aperture
  );
  import "DPI-C" function longint apz_m_comb_absent(
    input int h,
    input int aperture
  );
  import "DPI-C" function longint apz_m_comb_absent_runs(
    input int h,
    input int aperture
  );
  import "DPI-C" function int apz_m_comb_next(
    input  int h,
    output int number
  );
  import "DPI-C" function int apz_m_comb_last(
    input  int h,
    input  int aperture,
    output int number
  );
  import "DPI-C" function longint apz_m_comb_case(
    input int h,
    input int which
  );
  import "DPI-C" function int apz_m_comb_cases();
  import "DPI-C" function string apz_m_comb_case_name(input int which);

endpackage
