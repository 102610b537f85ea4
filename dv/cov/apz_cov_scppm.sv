module apz_cov_scppm
  import apz_pkg::*;
#(
    parameter int unsigned N_APERTURE = N_APERTURE_MAX
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic dp_rst_n,

    // ports
    input logic [N_APERTURE-1:0] i_ap_tvalid,
    input logic [N_APERTURE-1:0] o_ap_tready,
    input logic [N_APERTURE-1:0][AP_TUSER_W-1:0] i_ap_tuser,
    input logic o_m_awvalid,
    input logic i_m_awready,
    input logic o_m_wvalid,
    input logic i_m_wready,
    input logic i_m_bvalid,
    input logic [1:0] i_m_bresp,

    // settings
    input logic cfg_enable,
    input logic cfg_loopback,
    input logic [apz_regs_pkg::RING_IDX_W-1:0] cfg_ring_entries,
    input logic [apz_regs_pkg::RING_IDX_W-1:0] cfg_ring_rd_idx,
    input logic [apz_regs_pkg::RING_IDX_W-1:0] ring_wr_idx,

    // jobs and resets
    input logic desc_take,
    input desc_t desc,
    input logic job_flush,
    input logic abort,
    input logic soft_req,
    input logic lost_valid,

    // front end
    input logic cw_start,
    input sync_state_e sync_state,
    input logic ev_drop_cw,
    input logic ev_lock,
    input logic ev_loss,
    input logic sym_valid,
    input sym_t sym,
    input logic ch_ecc_sec,
    input logic ch_ecc_ded,

    // decoder
    input logic in_busy,
    input logic out_busy,
    input logic il_ecc_sec,
    input logic il_ecc_ded,
    input logic wdog_stuck,
    input logic idle,

    // records
    input logic cmp_valid,
    input logic cmp_ready,
    input cw_result_t cmp,
    input logic halted,
    input logic ev_axi_err,
    input logic ev_timeout,
    input logic ev_enc_len_err,

    // registers
    input logic i_apb_psel,
    input logic i_apb_penable,
    input logic i_apb_pwrite,
    input logic [apz_regs_pkg::APB_AW-1:0] i_apb_paddr,
    input logic ap_restart,

    // combiner
    input logic [N_APERTURE-1:0] comb_enable,
    input ap_delay_t [N_APERTURE-1:0] comb_delay,
    input logic [N_APERTURE-1:0] comb_present,
    input logic comb_define,
    input logic cb_valid,
    input beat_num_t cb_beat_num,
    input logic [N_APERTURE-1:0][BEAT_W-1:0] cb_data,
    input logic [N_APERTURE-1:0][LANES-1:0] cb_erased,
    input logic [N_APERTURE-1:0] cb_absent,
    input logic [N_APERTURE-1:0] cb_ev_late,
    input logic [N_APERTURE-1:0] cb_ev_absent_run,

    // ingest to compressor
    input mode_e ingest_mode,
    input logic fe_valid,
    input logic [N_APERTURE_MAX-1:0][LANES-1:0] fe_erased,
    input logic fe_sym_last
);

  localparam int OWED_W = 5;
  localparam logic [OWED_W-1:0] BURST_LIMIT = OWED_W'(8);
  localparam int RELOCK_W = 5;
  localparam logic [RELOCK_W-1:0] RELOCK_WINDOW = RELOCK_W'(16);

  logic record;
  logic decoded;
  logic [OWED_W-1:0] owed_r;
  logic ring_full;
  logic w_stalled;
  logic lost_r;
  logic taken_r;
  mode_e taken_mode_r;
  rate_e taken_rate_r;
  sync_state_e sync_prev_r;
  logic [RELOCK_W-1:0] relock_age_r;
  logic relock_recent;

  assign record = cmp_valid && cmp_ready;
  assign decoded = record && cmp.has_data && !cmp.aborted && !cmp.watchdog && !cmp.ecc_ded;
  assign w_stalled = o_m_wvalid && !i_m_wready;

  // the next ring entry is the one software has not read yet
  assign ring_full = cfg_enable && cfg_ring_entries != '0 &&
      ((ring_wr_idx + 1'b1 >= cfg_ring_entries) ? '0 : ring_wr_idx + 1'b1) == cfg_ring_rd_idx;

  // write bursts outstanding at the port, from the address handshake to the response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) owed_r <= '0;
    else owed_r <= owed_r + OWED_W'(o_m_awvalid && i_m_awready) - OWED_W'(i_m_bvalid);
  end

  // lock lost since the last lock, and the settings of the last job taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_r <= 1'b0;
      taken_r <= 1'b0;
      taken_mode_r <= MODE_M16;
      taken_rate_r <= RATE_1_2;
    end else begin
      if (ev_loss) lost_r <= 1'b1;
      else if (ev_lock) lost_r <= 1'b0;
      if (desc_take) begin
        taken_r <= 1'b1;
        taken_mode_r <= desc.mode;
        taken_rate_r <= desc.rate;
      end
    end
  end

  // cycles since sync went from FLYWHEEL to VERIFY, saturating
  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      sync_prev_r <= SYNC_SEARCH;
      relock_age_r <= '1;
    end else begin
      sync_prev_r <= sync_state;
      if (sync_state == SYNC_VERIFY && sync_prev_r == SYNC_FLYWHEEL) relock_age_r <= '0;
      else if (relock_age_r != '1) relock_age_r <= relock_age_r + 1'b1;
    end
  end
  assign relock_recent = (sync_state == SYNC_VERIFY && sync_prev_r == SYNC_FLYWHEEL) ||
      relock_age_r < RELOCK_WINDOW;

  // iteration outcomes
  cp_crc_pass_iter1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) decoded && cmp.good && cmp.iters == 1);

  cp_crc_pass_later :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) decoded && cmp.good && cmp.iters > 1);

  cp_iter_limit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    decoded && !cmp.crc_ok && cmp.iters == cmp.desc.iter_limit);

  cp_all_iterations_early_stop_off :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    decoded && !cmp.desc.early_stop && cmp.iters == cmp.desc.iter_limit && cmp.crc_ok);

  // every order and rate decoded
  cp_m16_rate12 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    decoded && cmp.good && cmp.desc.mode == MODE_M16 && cmp.desc.rate == RATE_1_2);

  cp_m16_rate23 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    decoded && cmp.good && cmp.desc.mode == MODE_M16 && cmp.desc.rate == RATE_2_3);

  cp_m32_rate12 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    decoded && cmp.good && cmp.desc.mode == MODE_M32 && cmp.desc.rate == RATE_1_2);

  cp_m32_rate23 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    decoded && cmp.good && cmp.desc.mode == MODE_M32 && cmp.desc.rate == RATE_2_3);

  cp_m64_rate12 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    decoded && cmp.good && cmp.desc.mode == MODE_M64 && cmp.desc.rate == RATE_1_2);

  cp_m64_rate23 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    decoded && cmp.good && cmp.desc.mode == MODE_M64 && cmp.desc.rate == RATE_2_3);

  cp_m128_rate12 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    decoded && cmp.good && cmp.desc.mode == MODE_M128 && cmp.desc.rate == RATE_1_2);

  cp_m128_rate23 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    decoded && cmp.good && cmp.desc.mode == MODE_M128 && cmp.desc.rate == RATE_2_3);

  cp_loopback_decoded :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) decoded && cmp.good && cfg_loopback);

  // memory errors
  cp_ext_double_mid_iteration :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) il_ecc_ded && (in_busy || out_busy));

  cp_ext_single_corrected :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) il_ecc_sec);

  cp_channel_single_corrected :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ch_ecc_sec);

  cp_channel_double :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ch_ecc_ded);

  cp_record_ecc_ded :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) record && cmp.ecc_ded);

  // symbols over NZ_MAX
  cp_symbol_over_nz_max :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sym_valid && sym.overflow);

  cp_record_overflow_crc_ok :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    decoded && cmp.ovf_count != '0 && cmp.crc_ok && !cmp.good);

  // sync
  cp_marker_erased_in_lock :
  cover property (@(posedge i_clk) disable iff (!dp_rst_n)
    sync_state == SYNC_FLYWHEEL && $past(sync_state) == SYNC_LOCK);

  cp_flywheel_back_to_lock :
  cover property (@(posedge i_clk) disable iff (!dp_rst_n)
    sync_state == SYNC_LOCK && $past(sync_state) == SYNC_FLYWHEEL);

  cp_lock_loss :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ev_loss);

  cp_lock_regain :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ev_lock && lost_r);

  cp_sync_lost_record :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) record && cmp.sync_lost);

  // a buffer taken for the provisional codeword just after a re-acquisition from FLYWHEEL, while
  // both SISOs run
  cp_relock_start_two_decoding :
  cover property (@(posedge i_clk) disable iff (!dp_rst_n)
    cw_start && sync_state == SYNC_VERIFY && relock_recent && in_busy && out_busy);

  // output side
  cp_w_stall_codeword_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) w_stalled && cw_start);

  cp_drop_while_w_stalled :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) w_stalled && ev_drop_cw);

  cp_ring_full_record_waiting :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ring_full && cmp_valid && !cmp_ready);

  cp_axi_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ev_axi_err);

  cp_bresp_timeout :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ev_timeout);

  cp_bursts_at_limit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) owed_r == BURST_LIMIT);

  cp_response_at_limit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) owed_r == BURST_LIMIT && i_m_bvalid);

  // cancels and job changes
  cp_abort :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) record && cmp.aborted);

  cp_abort_mid_decode :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) record && cmp.aborted && cmp.has_data);

  cp_watchdog :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) record && cmp.watchdog);

  cp_flush :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) job_flush);

  cp_mode_change :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) desc_take && taken_r && desc.mode != taken_mode_r);

  cp_rate_change :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) desc_take && taken_r && desc.rate != taken_rate_r);

  cp_encoder_length_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ev_enc_len_err);

  // resets
  cp_soft_reset_axi_busy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) soft_req && (o_m_awvalid || o_m_wvalid));

  cp_soft_reset_decoding :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) soft_req && !idle);

  cp_soft_reset_halted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) soft_req && halted);

  cp_lost_to_reset :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) lost_valid);

  // aperture inputs: the beat number of aperture 0 through its wrap, and beats on the others
  logic       ap0_taken_r;
  beat_num_t  ap0_number_r;
  ap_mask_t   ap_taken;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ap0_taken_r <= 1'b0;
      ap0_number_r <= '0;
    end else if (i_ap_tvalid[0] && o_ap_tready[0]) begin
      ap0_taken_r <= 1'b1;
      ap0_number_r <= i_ap_tuser[0][AP_TUSER_W-1-:BEAT_NUM_W];
    end
  end

  assign ap_taken = ap_mask_t'(i_ap_tvalid & o_ap_tready);

  cp_ap0_number_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    ap_taken[0] && ap0_taken_r && ap0_number_r == '1 &&
    i_ap_tuser[0][AP_TUSER_W-1-:BEAT_NUM_W] == '0);

  cp_ap_upper_beat :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (ap_taken & 4'b1110) != '0);

  // aperture cases
  localparam int unsigned SHIFT_W = $clog2(LANES);
  localparam int unsigned BURST_BEATS = 16;
  localparam int unsigned BURST_W = $clog2(BURST_BEATS + 1);
  localparam int unsigned ALTERNATE_CYCLES = 16;
  localparam int unsigned ALTERNATE_W = $clog2(ALTERNATE_CYCLES + 1);
  localparam int unsigned LOCK_FRAMES = 3;
  localparam int unsigned SINCE_W = 17;
  // the weakest signals of the aperture tests (Ks/Kb of 1,200 and below), at which the model fails
  // every codeword of the gain test on each aperture alone
  localparam logic [SCALE_W-1:0] WEAK_SCALE = SCALE_W'(57);

  ap_mask_t valid_all;
  ap_mask_t enabled;
  ap_mask_t offered;
  logic     four_enabled;

  assign valid_all = ap_mask_t'(i_ap_tvalid);
  assign enabled = ap_mask_t'(comb_enable);
  assign offered = valid_all & enabled;
  assign four_enabled = N_APERTURE == N_APERTURE_MAX && enabled == '1;

  // settings in force: delays, scales and erasure metrics
  logic delays_distinct;
  logic delay_unaligned;
  logic scales_distinct;
  logic scales_weak;
  logic job_differs;

  always_comb begin
    delays_distinct = 1'b1;
    delay_unaligned = 1'b0;
    for (int i = 0; i < N_APERTURE; i++) begin
      if (comb_delay[i][SHIFT_W-1:0] != '0) delay_unaligned = 1'b1;
      for (int j = i + 1; j < N_APERTURE; j++) begin
        if (comb_delay[i] == comb_delay[j]) delays_distinct = 1'b0;
      end
    end
  end

  always_comb begin
    scales_distinct = 1'b1;
    scales_weak = 1'b1;
    for (int i = 0; i < N_APERTURE_MAX; i++) begin
      if (cmp.desc.scale[i] == '0 || cmp.desc.scale[i] > WEAK_SCALE) scales_weak = 1'b0;
      for (int j = i + 1; j < N_APERTURE_MAX; j++) begin
        if (cmp.desc.scale[i] == cmp.desc.scale[j]) scales_distinct = 1'b0;
      end
    end
  end

  // last decoded record
  logic                        prev_decoded_r;
  mode_e                       prev_mode_r;
  scale_t [N_APERTURE_MAX-1:0] prev_scale_r;
  erase_t [N_APERTURE_MAX-1:0] prev_erase_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_decoded_r <= 1'b0;
    end else if (decoded) begin
      prev_decoded_r <= 1'b1;
      prev_mode_r <= cmp.desc.mode;
      prev_scale_r <= cmp.desc.scale;
      prev_erase_r <= cmp.desc.erase;
    end
  end

  always_comb begin
    job_differs = prev_decoded_r && cmp.desc.mode != prev_mode_r;
    for (int i = 0; i < N_APERTURE; i++) begin
      if (cmp.desc.scale[i] == prev_scale_r[i] || cmp.desc.erase[i] == prev_erase_r[i])
        job_differs = 1'b0;
    end
  end

  // beat numbers taken at every aperture
  beat_num_t [N_APERTURE-1:0] number_r;
  logic      [N_APERTURE-1:0] numbered_r;
  logic                       number_ahead;
  logic                       number_behind;
  logic                       upper_wrap;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      numbered_r <= '0;
    end else begin
      for (int a = 0; a < N_APERTURE; a++) begin
        if (ap_taken[a]) begin
          numbered_r[a] <= 1'b1;
          number_r[a] <= i_ap_tuser[a][AP_TUSER_W-1-:BEAT_NUM_W];
        end
      end
    end
  end

  always_comb begin
    number_ahead = 1'b0;
    number_behind = 1'b0;
    upper_wrap = 1'b0;
    for (int a = 0; a < N_APERTURE; a++) begin
      beat_num_t step;
      step = i_ap_tuser[a][AP_TUSER_W-1-:BEAT_NUM_W] - number_r[a];
      if (ap_taken[a] && numbered_r[a]) begin
        if (!step[BEAT_NUM_W-1] && step > beat_num_t'(1)) number_ahead = 1'b1;
        if (step[BEAT_NUM_W-1] || step == '0) number_behind = 1'b1;
        if (a > 0 && number_r[a] == '1 && step == beat_num_t'(1)) upper_wrap = 1'b1;
      end
    end
  end

  // combined beats since the last restart or datapath reset
  logic                  cb_seen_r;
  beat_num_t             cb_last_r;
  logic [N_APERTURE-1:0] heard_r;
  logic [N_APERTURE-1:0] absent_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !dp_rst_n || ap_restart) begin
      cb_seen_r <= 1'b0;
      heard_r <= '0;
      absent_prev_r <= '0;
    end else begin
      heard_r <= heard_r | (i_ap_tvalid & o_ap_tready & comb_enable);
      if (cb_valid) begin
        cb_seen_r <= 1'b1;
        absent_prev_r <= cb_absent;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (cb_valid) cb_last_r <= cb_beat_num;
  end

  // erasure bursts and erasures behind a detection on the combined beats
  logic [N_APERTURE-1:0] all_erased;
  logic [N_APERTURE-1:0] some_clear;
  logic                  burst_one;
  logic                  burst_every;
  logic                  erased_after_count;
  logic [   BURST_W-1:0] burst_one_r;
  logic [   BURST_W-1:0] burst_every_r;

  always_comb begin
    erased_after_count = 1'b0;
    for (int a = 0; a < N_APERTURE; a++) begin
      all_erased[a] = comb_enable[a] && !cb_absent[a] && cb_erased[a] == '1;
      some_clear[a] = comb_enable[a] && !cb_absent[a] && cb_erased[a] != '1;
      for (int l = 0; l + 1 < LANES; l++) begin
        if (comb_enable[a] && cb_data[a][l*COUNT_W+:COUNT_W] != '0 && !cb_erased[a][l] &&
            cb_erased[a][l+1])
          erased_after_count = 1'b1;
      end
    end
  end

  assign burst_one = all_erased != '0 && some_clear != '0;
  assign burst_every = four_enabled && all_erased == comb_enable;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !dp_rst_n) begin
      burst_one_r <= '0;
      burst_every_r <= '0;
    end else if (cb_valid) begin
      if (!burst_one) burst_one_r <= '0;
      else if (burst_one_r != BURST_W'(BURST_BEATS)) burst_one_r <= burst_one_r + 1'b1;
      if (!burst_every) burst_every_r <= '0;
      else if (burst_every_r != BURST_W'(BURST_BEATS)) burst_every_r <= burst_every_r + 1'b1;
    end
  end

  // erasure runs of every aperture within one symbol at the compressor input
  logic [N_APERTURE_MAX-1:0] run_seen_r;
  logic [N_APERTURE_MAX-1:0] tail_erased_r;
  logic                      two_runs;

  always_comb begin
    two_runs = 1'b0;
    for (int a = 0; a < N_APERTURE_MAX; a++) begin
      logic [LANES-1:0] starts;
      starts = fe_erased[a] & ~{fe_erased[a][LANES-2:0], tail_erased_r[a]};
      if ((starts != '0 && run_seen_r[a]) || (starts & (starts - 1'b1)) != '0) two_runs = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !dp_rst_n) begin
      run_seen_r <= '0;
      tail_erased_r <= '0;
    end else if (fe_valid) begin
      for (int a = 0; a < N_APERTURE_MAX; a++) begin
        logic [LANES-1:0] starts;
        starts = fe_erased[a] & ~{fe_erased[a][LANES-2:0], tail_erased_r[a]};
        run_seen_r[a] <= !fe_sym_last && (run_seen_r[a] || starts != '0);
        tail_erased_r[a] <= !fe_sym_last && fe_erased[a][LANES-1];
      end
    end
  end

  // two apertures valid on alternate cycles
  logic                   alternate;
  logic                   valid0_prev_r;
  logic [ALTERNATE_W-1:0] alternate_r;

  assign alternate = enabled[1:0] == 2'b11 && valid_all[0] != valid_all[1] &&
      valid_all[0] != valid0_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid0_prev_r <= 1'b0;
      alternate_r <= '0;
    end else begin
      valid0_prev_r <= valid_all[0];
      if (!alternate) alternate_r <= '0;
      else if (alternate_r != ALTERNATE_W'(ALTERNATE_CYCLES)) alternate_r <= alternate_r + 1'b1;
    end
  end

  // soft reset of the datapath, its first and last cycles
  logic soft_hold_r;
  logic soft_req_prev_r;
  logic soft_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      soft_hold_r <= 1'b0;
      soft_req_prev_r <= 1'b0;
    end else begin
      soft_hold_r <= !dp_rst_n && soft_req;
      soft_req_prev_r <= soft_req;
    end
  end

  assign soft_end = dp_rst_n && soft_hold_r;

  // combined beats from a restart in lock or a soft reset to the next lock
  logic               restart_wait_r;
  logic               soft_wait_r;
  logic [SINCE_W-1:0] restart_beats_r;
  logic [SINCE_W-1:0] soft_beats_r;
  logic [SINCE_W-1:0] lock_bound;

  assign lock_bound = SINCE_W'(LOCK_FRAMES * mode_frame_beats(ingest_mode));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !dp_rst_n) begin
      restart_wait_r <= 1'b0;
      restart_beats_r <= '0;
    end else if (ap_restart && sync_state == SYNC_LOCK) begin
      restart_wait_r <= 1'b1;
      restart_beats_r <= '0;
    end else if (ev_lock) begin
      restart_wait_r <= 1'b0;
    end else if (cb_valid && restart_beats_r != '1) begin
      restart_beats_r <= restart_beats_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !dp_rst_n) begin
      soft_beats_r <= '0;
    end else if (soft_end) begin
      soft_beats_r <= '0;
    end else if (cb_valid && soft_beats_r != '1) begin
      soft_beats_r <= soft_beats_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) soft_wait_r <= 1'b0;
    else if (soft_end) soft_wait_r <= 1'b1;
    else if (ev_lock) soft_wait_r <= 1'b0;
  end

  // four apertures of unequal signal, delays and gaps
  cp_ap_unequal_signal_good :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    decoded && cmp.good && four_enabled && cmp.desc.absent == '0 && scales_distinct);

  cp_ap_unaligned_delays :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    cb_valid && four_enabled && cb_absent == '0 && delays_distinct && delay_unaligned);

  cp_ap_independent_gaps :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    dp_rst_n && four_enabled && $countones(offered) == 2);

  cp_ap_arrival_skew :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    comb_define && four_enabled && (comb_present & comb_enable) != comb_enable);

  // combining gain
  cp_ap_weak_good :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    decoded && cmp.good && four_enabled && cmp.desc.absent == '0 && scales_weak);

  cp_ap_two_aperture_good :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    decoded && cmp.good && N_APERTURE == 2 && enabled == 4'b0011 && cmp.desc.absent == '0);

  // stopped and silent apertures
  cp_ap_absent_run_in_lock :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    cb_ev_absent_run != '0 && sync_state == SYNC_LOCK);

  cp_ap_absent_return :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    cb_valid && (absent_prev_r & ~cb_absent & comb_enable) != '0);

  cp_ap_record_absent :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) decoded && cmp.desc.absent != '0);

  cp_ap_silent_from_restart :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cb_valid && (cb_absent & ~heard_r) != '0);

  cp_ap_alternate_cycles :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    alternate_r == ALTERNATE_W'(ALTERNATE_CYCLES));

  cp_ap_alternate_from_restart :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    cb_valid && !cb_seen_r && alternate_r == ALTERNATE_W'(ALTERNATE_CYCLES));

  // beat numbers
  cp_ap_number_ahead :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) number_ahead);

  cp_ap_number_behind :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) number_behind);

  cp_ap_late_beat :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cb_ev_late != '0);

  cp_ap_upper_number_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) upper_wrap);

  cp_ap_combined_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    cb_valid && cb_seen_r && cb_last_r == '1 && cb_beat_num == '0);

  // erasures
  cp_ap_burst_one :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) burst_one_r == BURST_W'(BURST_BEATS));

  cp_ap_burst_every :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) burst_every_r == BURST_W'(BURST_BEATS));

  cp_ap_erased_after_count :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) cb_valid && erased_after_count);

  cp_ap_two_erasure_runs :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fe_valid && two_runs);

  // jobs
  cp_ap_job_change_good :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) decoded && cmp.good && job_differs);

  // restarts and soft resets in traffic
  cp_ap_restart_in_lock :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ap_restart && sync_state == SYNC_LOCK);

  cp_ap_access_after_restart :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ap_restart && i_apb_psel);

  cp_ap_soft_reset_in_lock :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    soft_req && !soft_req_prev_r && sync_state == SYNC_LOCK && enabled != '0);

  cp_ap_valid_in_reset :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !dp_rst_n && soft_req && offered != '0);

  cp_ap_ctrl_after_soft_reset :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    soft_end && i_apb_psel && i_apb_penable && i_apb_pwrite &&
        i_apb_paddr == apz_regs_pkg::ADDR_AP_CTRL);

  cp_ap_lock_after_restart :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    ev_lock && restart_wait_r && restart_beats_r <= lock_bound);

  cp_ap_lock_after_soft_reset :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    ev_lock && soft_wait_r && soft_beats_r <= lock_bound);

  cp_ap_lock_upper_alone :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    ev_lock && $onehot(enabled) && !enabled[0]);

endmodule

bind apz_scppm apz_cov_scppm #(
    .N_APERTURE(N_APERTURE)
) u_cov_scppm (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .dp_rst_n        (dp_rst_n),
    .i_ap_tvalid     (i_ap_tvalid),
    .o_ap_tready     (o_ap_tready),
    .i_ap_tuser      (i_ap_tuser),
    .o_m_awvalid     (o_m_awvalid),
    .i_m_awready     (i_m_awready),
    .o_m_wvalid      (o_m_wvalid),
    .i_m_wready      (i_m_wready),
    .i_m_bvalid      (i_m_bvalid),
    .i_m_bresp       (i_m_bresp),
    .cfg_enable      (cfg_enable),
    .cfg_loopback    (cfg_loopback),
    .cfg_ring_entries(cfg_ring_entries),
    .cfg_ring_rd_idx (cfg_ring_rd_idx),
    .ring_wr_idx     (ring_wr_idx),
    .desc_take       (desc_take),
    .desc            (desc),
    .job_flush       (job_flush),
    .abort           (abort),
    .soft_req        (soft_req),
    .lost_valid      (lost_valid),
    .cw_start        (cw_start),
    .sync_state      (sync_state),
    .ev_drop_cw      (ev_drop_cw),
    .ev_lock         (ev_lock),
    .ev_loss         (ev_loss),
    .sym_valid       (sym_valid),
    .sym             (sym),
    .ch_ecc_sec      (ch_ecc_sec),
    .ch_ecc_ded      (ch_ecc_ded),
    .in_busy         (in_busy),
    .out_busy        (out_busy),
    .il_ecc_sec      (il_ecc_sec),
    .il_ecc_ded      (il_ecc_ded),
    .wdog_stuck      (wdog_stuck),
    .idle            (idle),
    .cmp_valid       (cmp_valid),
    .cmp_ready       (cmp_ready),
    .cmp             (cmp),
    .halted          (halted),
    .ev_axi_err      (ev_axi_err),
    .ev_timeout      (ev_timeout),
    .ev_enc_len_err  (ev_enc_len_err),
    .i_apb_psel      (i_apb_psel),
    .i_apb_penable   (i_apb_penable),
    .i_apb_pwrite    (i_apb_pwrite),
    .i_apb_paddr     (i_apb_paddr),
    .ap_restart      (ap_restart),
    .comb_enable     (u_combine.enable_r),
    .comb_delay      (u_combine.delay_r),
    .comb_present    (u_combine.present),
    .comb_define     (u_combine.define),
    .cb_valid        (cb_valid),
    .cb_beat_num     (cb_beat_num),
    .cb_data         (cb_data),
    .cb_erased       (cb_erased),
    .cb_absent       (cb_absent),
    .cb_ev_late      (cb_ev_late),
    .cb_ev_absent_run(cb_ev_absent_run),
    .ingest_mode     (u_ingest.mode_r),
    .fe_valid        (fe_valid),
    .fe_erased       (fe_erased),
    .fe_sym_last     (fe_sym_last)
);
