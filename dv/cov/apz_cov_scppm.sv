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
    input logic ev_enc_len_err
);

  localparam int OWED_W = 5;
  localparam logic [OWED_W-1:0] BURST_LIMIT = OWED_W'(8);

  logic record;
  logic decoded;
  logic [OWED_W-1:0] owed_r;
  logic ring_full;
  logic w_stalled;
  logic lost_r;
  logic taken_r;
  mode_e taken_mode_r;
  rate_e taken_rate_r;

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
    .ev_enc_len_err  (ev_enc_len_err)
);
