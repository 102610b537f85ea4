module apz_scppm
  import apz_pkg::*;
#(
    parameter int unsigned N_APERTURE = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // slot streams of the apertures
    input  logic [N_APERTURE-1:0]                 i_ap_tvalid,
    output logic [N_APERTURE-1:0]                 o_ap_tready,
    input  logic [N_APERTURE-1:0][    BEAT_W-1:0] i_ap_tdata,
    input  logic [N_APERTURE-1:0][AP_TUSER_W-1:0] i_ap_tuser,

    // user frames to encode
    input  logic        i_data_tvalid,
    output logic        o_data_tready,
    input  logic [63:0] i_data_tdata,
    input  logic [ 7:0] i_data_tkeep,
    input  logic        i_data_tlast,

    // encoded slot stream
    output logic              o_tx_tvalid,
    input  logic              i_tx_tready,
    output logic [BEAT_W-1:0] o_tx_tdata,
    output logic              o_tx_tlast,

    // axi4 write master
    output logic         o_m_awvalid,
    input  logic         i_m_awready,
    output logic [ 39:0] o_m_awaddr,
    output logic [  7:0] o_m_awlen,
    output logic [  2:0] o_m_awsize,
    output logic [  1:0] o_m_awburst,
    output logic [  3:0] o_m_awid,
    output logic [  3:0] o_m_awcache,
    output logic [  2:0] o_m_awprot,
    output logic         o_m_wvalid,
    input  logic         i_m_wready,
    output logic [127:0] o_m_wdata,
    output logic [ 15:0] o_m_wstrb,
    output logic         o_m_wlast,
    input  logic         i_m_bvalid,
    output logic         o_m_bready,
    input  logic [  1:0] i_m_bresp,
    input  logic [  3:0] i_m_bid,

    // apb4 registers
    input  logic        i_apb_psel,
    input  logic        i_apb_penable,
    input  logic        i_apb_pwrite,
    input  logic [11:0] i_apb_paddr,
    input  logic [31:0] i_apb_pwdata,
    input  logic [ 3:0] i_apb_pstrb,
    input  logic [ 2:0] i_apb_pprot,
    output logic        o_apb_pready,
    output logic [31:0] o_apb_prdata,
    output logic        o_apb_pslverr,

    output logic o_irq
);

  // resets
  logic dp_rst_n;

  // register settings
  logic cfg_enable;
  logic cfg_loopback;
  mode_thr_t cfg_acq_thr;
  mode_thr_t cfg_lock_thr;
  logic [LOSS_W-1:0] cfg_loss_count;
  logic [31:0] cfg_wdog_cycles;
  logic [apz_regs_pkg::RING_AW-1:0] cfg_ring_base;
  logic [apz_regs_pkg::RING_IDX_W-1:0] cfg_ring_entries;
  logic [apz_regs_pkg::RING_IDX_W-1:0] cfg_ring_rd_idx;
  logic [31:0] cfg_bresp_timeout;
  logic enc_enable;
  mode_e enc_mode;
  rate_e enc_rate;
  count_t enc_pulse;

  // registers and job manager
  logic job_push;
  apz_regs_pkg::job_cfg_t job_cfg;
  logic job_push_ready;
  logic job_flush;
  logic job_abort;
  job_t job_abort_id;
  logic soft_start;
  apz_regs_pkg::job_status_t job_status;
  logic ev_job_end;
  logic ev_soft_done;

  // error injection
  logic ch_inj_arm;
  logic ch_inj_double;
  logic il_inj_arm;
  logic il_inj_double;

  // job manager to the datapath
  logic desc_valid;
  desc_t desc;
  logic desc_take;
  logic abort;
  job_t abort_job;
  logic soft_req;
  logic drained;
  logic lost_valid;
  seq_t lost_upto;

  // aperture settings and status
  logic ap_restart;
  ap_mask_t ap_enable;
  ap_delay_t [N_APERTURE_MAX-1:0] ap_delay;
  beat_num_t marker_beat;
  logic marker_valid;

  // combiner outputs, N_APERTURE wide
  logic cb_valid;
  beat_num_t cb_beat_num;
  logic [N_APERTURE-1:0][BEAT_W-1:0] cb_data;
  logic [N_APERTURE-1:0][LANES-1:0] cb_erased;
  logic [N_APERTURE-1:0] cb_absent;
  logic [N_APERTURE-1:0] cb_absent_now;
  logic [N_APERTURE-1:0] cb_ev_late;
  logic [N_APERTURE-1:0] cb_ev_absent;
  logic [N_APERTURE-1:0] cb_ev_absent_run;

  // combined beats and events, four apertures wide
  logic [N_APERTURE_MAX-1:0][BEAT_W-1:0] comb_data;
  logic [N_APERTURE_MAX-1:0][LANES-1:0] comb_erased;
  ap_mask_t comb_absent;
  ap_mask_t ap_absent_now;
  ap_mask_t ev_ap_late;
  ap_mask_t ev_ap_absent;
  ap_mask_t ev_ap_absent_run;

  // encoder stream
  logic enc_tvalid;
  logic enc_tready;
  logic [BEAT_W-1:0] enc_tdata;
  logic enc_tlast;
  logic lb_tvalid;
  logic lb_tready;
  logic ev_enc_frame;
  logic ev_enc_len_err;

  // ingest to compressor
  logic fe_valid;
  logic [N_APERTURE_MAX-1:0][BEAT_W-1:0] fe_data;
  logic [N_APERTURE_MAX-1:0][LANES-1:0] fe_erased;
  ap_mask_t fe_absent;
  logic [BEAT_IDX_W-1:0] fe_beat;
  logic fe_sym_last;
  logic fe_cw_first;
  logic fe_cw_last;
  logic fe_commit;
  desc_t fe_desc;
  logic fe_discard;
  logic fe_lost;
  logic cw_start;
  logic buf_free;
  sync_state_e sync_state;
  logic ev_drop_cw;
  logic ev_drop_beat;
  logic ev_lock;
  logic ev_loss;

  // compressor to channel store
  logic sym_valid;
  sym_t sym;
  logic sym_cw_last;
  ap_mask_t sym_absent;
  logic [OVF_CNT_W-1:0] sym_ovf_count;
  logic ps_commit;
  desc_t ps_desc;
  logic ps_discard;
  logic ps_lost;

  // channel store to iteration controller
  logic rdy_valid;
  logic rdy_ready;
  chbuf_t rdy_buf;
  desc_t rdy_desc;
  logic [OVF_CNT_W-1:0] rdy_ovf_count;
  logic rdy_sync_lost;
  logic rel_valid;
  chbuf_t rel_buf;
  logic ch_ecc_sec;
  logic ch_ecc_ded;
  chbuf_t ch_ecc_buf;

  // channel store rows
  logic ch_rd_valid;
  chbuf_t ch_rd_buf;
  row_t ch_rd_row;
  sym_t [ROW_SYMS-1:0] ch_rd_sym;

  // inner pass control
  logic in_start;
  slot_id_t in_slot;
  chbuf_t in_buf;
  desc_t in_desc;
  logic in_first;
  logic in_cancel;
  logic in_busy;
  logic in_done;

  // extrinsic memory, inner side
  logic in_rd_valid;
  slot_id_t in_rd_slot;
  mode_e in_rd_mode;
  sym_idx_t [MAX_SEGS-1:0] in_rd_sym;
  llr_t [IL_LANES-1:0] in_rd_llr;
  logic in_wr_valid;
  slot_id_t in_wr_slot;
  mode_e in_wr_mode;
  sym_idx_t [MAX_SEGS-1:0] in_wr_sym;
  logic [IL_LANES-1:0] in_wr_mask;
  llr_t [IL_LANES-1:0] in_wr_llr;

  // outer pass control
  logic out_start;
  slot_id_t out_slot;
  decbuf_t out_dec;
  desc_t out_desc;
  logic out_first;
  logic out_cancel;
  logic out_busy;
  logic out_done;

  // extrinsic memory, outer side
  logic ol_rd_valid;
  slot_id_t ol_rd_slot;
  rate_e ol_rd_rate;
  step_t ol_rd_step;
  llr_t [N_OUTER-1:0][1:0] ol_rd_llr;
  pos_t [N_OUTER-1:0][1:0] ol_rd_pos;
  logic [N_OUTER-1:0][1:0] ol_rd_use;
  logic ol_wr_valid;
  slot_id_t ol_wr_slot;
  pos_t [N_OUTER-1:0][1:0] ol_wr_pos;
  logic [N_OUTER-1:0][1:0] ol_wr_mask;
  llr_t [N_OUTER-1:0][1:0] ol_wr_llr;
  logic il_ecc_sec;
  logic il_ecc_ded;
  slot_id_t il_ecc_slot;

  // decisions
  logic dec_valid;
  decbuf_t dec_buf;
  step_t dec_step;
  logic [N_OUTER-1:0] dec_bits;
  logic [N_OUTER-1:0] dec_use;

  // iteration controller to output dma
  logic cmp_valid;
  logic cmp_ready;
  cw_result_t cmp;
  logic dec_rd_valid;
  decbuf_t dec_rd_buf;
  logic [DEC_ADDR_W-1:0] dec_rd_word;
  logic [DEC_WORD_W-1:0] dec_rd_data;
  logic dec_free_valid;
  decbuf_t dec_free_buf;
  logic wdog_stuck;
  logic idle;
  logic core_idle;
  logic dma_busy;

  // output dma status
  logic [apz_regs_pkg::RING_IDX_W-1:0] ring_wr_idx;
  seq_t oldest_unreported;
  logic halted;
  logic ev_record;
  logic ev_axi_err;
  logic ev_timeout;

  // loopback select
  // in loopback the ingest's hold between codewords back-pressures the encoder, and tx stays idle
  assign lb_tvalid   = cfg_loopback && enc_tvalid;
  assign enc_tready  = cfg_loopback ? lb_tready : i_tx_tready;
  assign o_tx_tvalid = !cfg_loopback && enc_tvalid;
  assign o_tx_tdata  = enc_tdata;
  assign o_tx_tlast  = enc_tlast;

  // registers
  apz_regs #(
      .N_APERTURE(N_APERTURE)
  ) u_regs (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_apb_psel         (i_apb_psel),
      .i_apb_penable      (i_apb_penable),
      .i_apb_pwrite       (i_apb_pwrite),
      .i_apb_paddr        (i_apb_paddr),
      .i_apb_pwdata       (i_apb_pwdata),
      .i_apb_pstrb        (i_apb_pstrb),
      .i_apb_pprot        (i_apb_pprot),
      .o_apb_pready       (o_apb_pready),
      .o_apb_prdata       (o_apb_prdata),
      .o_apb_pslverr      (o_apb_pslverr),
      .o_irq              (o_irq),
      .o_cfg_enable       (cfg_enable),
      .o_cfg_loopback     (cfg_loopback),
      .o_job_push         (job_push),
      .o_job_cfg          (job_cfg),
      .i_job_push_ready   (job_push_ready),
      .o_job_flush        (job_flush),
      .o_job_abort        (job_abort),
      .o_job_abort_id     (job_abort_id),
      .o_soft_start       (soft_start),
      .i_job_status       (job_status),
      .i_ev_job_end       (ev_job_end),
      .i_ev_soft_done     (ev_soft_done),
      .o_cfg_acq_thr      (cfg_acq_thr),
      .o_cfg_lock_thr     (cfg_lock_thr),
      .o_cfg_loss_count   (cfg_loss_count),
      .i_sync_state       (sync_state),
      .i_ev_drop_cw       (ev_drop_cw),
      .i_ev_drop_beat     (ev_drop_beat),
      .i_ev_lock          (ev_lock),
      .i_ev_loss          (ev_loss),
      .o_wdog_cycles      (cfg_wdog_cycles),
      .i_wdog_stuck       (wdog_stuck),
      .i_idle             (idle),
      .i_cmp_valid        (cmp_valid),
      .i_cmp_ready        (cmp_ready),
      .i_cmp              (cmp),
      .o_ch_inj_arm       (ch_inj_arm),
      .o_ch_inj_double    (ch_inj_double),
      .o_il_inj_arm       (il_inj_arm),
      .o_il_inj_double    (il_inj_double),
      .i_ch_ecc_sec       (ch_ecc_sec),
      .i_ch_ecc_ded       (ch_ecc_ded),
      .i_il_ecc_sec       (il_ecc_sec),
      .i_il_ecc_ded       (il_ecc_ded),
      .o_cfg_ring_base    (cfg_ring_base),
      .o_cfg_ring_entries (cfg_ring_entries),
      .o_cfg_ring_rd_idx  (cfg_ring_rd_idx),
      .o_cfg_bresp_timeout(cfg_bresp_timeout),
      .i_ring_wr_idx      (ring_wr_idx),
      .i_oldest_unreported(oldest_unreported),
      .i_halted           (halted),
      .i_ev_record        (ev_record),
      .i_ev_axi_err       (ev_axi_err),
      .i_ev_timeout       (ev_timeout),
      .o_enc_enable       (enc_enable),
      .o_enc_mode         (enc_mode),
      .o_enc_rate         (enc_rate),
      .o_enc_pulse        (enc_pulse),
      .i_ev_enc_frame     (ev_enc_frame),
      .i_ev_enc_len_err   (ev_enc_len_err),
      .o_ap_restart       (ap_restart),
      .o_ap_enable        (ap_enable),
      .o_ap_delay         (ap_delay),
      .i_ap_absent_now    (ap_absent_now),
      .i_ev_ap_late       (ev_ap_late),
      .i_ev_ap_absent     (ev_ap_absent),
      .i_ev_ap_absent_run (ev_ap_absent_run),
      .i_marker_beat      (marker_beat),
      .i_marker_valid     (marker_valid)
  );

  // job manager, source of the datapath reset
  apz_jobmgr u_jobmgr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg_enable  (cfg_enable),
      .i_push        (job_push),
      .i_push_job    (job_cfg),
      .o_push_ready  (job_push_ready),
      .i_flush       (job_flush),
      .i_abort       (job_abort),
      .i_abort_id    (job_abort_id),
      .i_soft_start  (soft_start),
      .o_status      (job_status),
      .o_ev_job_end  (ev_job_end),
      .o_ev_soft_done(ev_soft_done),
      .o_desc_valid  (desc_valid),
      .o_desc        (desc),
      .i_desc_take   (desc_take),
      .o_abort       (abort),
      .o_abort_job   (abort_job),
      .o_soft_req    (soft_req),
      .i_drained     (drained),
      .o_lost_valid  (lost_valid),
      .o_lost_upto   (lost_upto),
      .o_dp_rst_n    (dp_rst_n)
  );

  // encoder
  apz_encoder u_encoder (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_dp_rst_n   (dp_rst_n),
      .i_soft_busy  (job_status.soft_busy),
      .i_cfg_enable (enc_enable),
      .i_cfg_mode   (enc_mode),
      .i_cfg_rate   (enc_rate),
      .i_cfg_pulse  (enc_pulse),
      .i_data_tvalid(i_data_tvalid),
      .o_data_tready(o_data_tready),
      .i_data_tdata (i_data_tdata),
      .i_data_tkeep (i_data_tkeep),
      .i_data_tlast (i_data_tlast),
      .o_tx_tvalid  (enc_tvalid),
      .i_tx_tready  (enc_tready),
      .o_tx_tdata   (enc_tdata),
      .o_tx_tlast   (enc_tlast),
      .o_ev_frame   (ev_enc_frame),
      .o_ev_len_err (ev_enc_len_err)
  );

  // aperture combiner
  apz_combine #(
      .N_APERTURE(N_APERTURE)
  ) u_combine (
      .i_clk          (i_clk),
      .i_rst_n        (dp_rst_n),
      .i_ap_tvalid    (i_ap_tvalid),
      .o_ap_tready    (o_ap_tready),
      .i_ap_tdata     (i_ap_tdata),
      .i_ap_tuser     (i_ap_tuser),
      .i_restart      (ap_restart),
      .i_cfg_enable   (ap_enable[N_APERTURE-1:0]),
      .i_cfg_delay    (ap_delay[N_APERTURE-1:0]),
      .o_valid        (cb_valid),
      .o_beat_num     (cb_beat_num),
      .o_data         (cb_data),
      .o_erased       (cb_erased),
      .o_absent       (cb_absent),
      .o_absent_now   (cb_absent_now),
      .o_ev_late      (cb_ev_late),
      .o_ev_absent    (cb_ev_absent),
      .o_ev_absent_run(cb_ev_absent_run)
  );

  // apertures beyond the build are presented as not enabled
  for (genvar a = 0; a < N_APERTURE_MAX; a++) begin : g_pad
    if (a < N_APERTURE) begin : g_present
      assign comb_data[a]        = cb_data[a];
      assign comb_erased[a]      = cb_erased[a];
      assign comb_absent[a]      = cb_absent[a];
      assign ap_absent_now[a]    = cb_absent_now[a];
      assign ev_ap_late[a]       = cb_ev_late[a];
      assign ev_ap_absent[a]     = cb_ev_absent[a];
      assign ev_ap_absent_run[a] = cb_ev_absent_run[a];
    end else begin : g_missing
      assign comb_data[a]        = '0;
      assign comb_erased[a]      = '1;
      assign comb_absent[a]      = 1'b0;
      assign ap_absent_now[a]    = 1'b0;
      assign ev_ap_late[a]       = 1'b0;
      assign ev_ap_absent[a]     = 1'b0;
      assign ev_ap_absent_run[a] = 1'b0;
    end
  end

  // the settings of apertures beyond the build stay 0
  for (genvar a = N_APERTURE; a < N_APERTURE_MAX; a++) begin : g_unused_settings
    logic unused_settings;
    assign unused_settings = ^{ap_enable[a], ap_delay[a]};
  end

  // ingest and sync
  apz_ingest u_ingest (
      .i_clk           (i_clk),
      .i_rst_n         (dp_rst_n),
      .i_cb_valid      (cb_valid),
      .i_cb_beat_num   (cb_beat_num),
      .i_cb_data       (comb_data),
      .i_cb_erased     (comb_erased),
      .i_cb_absent     (comb_absent),
      .i_restart       (ap_restart),
      .i_lb_tvalid     (lb_tvalid),
      .o_lb_tready     (lb_tready),
      .i_lb_tdata      (enc_tdata),
      .i_cfg_loopback  (cfg_loopback),
      .i_cfg_acq_thr   (cfg_acq_thr),
      .i_cfg_lock_thr  (cfg_lock_thr),
      .i_cfg_loss_count(cfg_loss_count),
      .i_desc_valid    (desc_valid),
      .i_desc          (desc),
      .o_desc_take     (desc_take),
      .i_buf_free      (buf_free),
      .o_fe_valid      (fe_valid),
      .o_fe_data       (fe_data),
      .o_fe_erased     (fe_erased),
      .o_fe_absent     (fe_absent),
      .o_fe_beat       (fe_beat),
      .o_fe_sym_last   (fe_sym_last),
      .o_fe_cw_first   (fe_cw_first),
      .o_fe_cw_last    (fe_cw_last),
      .o_fe_commit     (fe_commit),
      .o_fe_desc       (fe_desc),
      .o_fe_discard    (fe_discard),
      .o_fe_lost       (fe_lost),
      .o_cw_start      (cw_start),
      .o_sync_state    (sync_state),
      .o_ev_drop_cw    (ev_drop_cw),
      .o_ev_drop_beat  (ev_drop_beat),
      .o_ev_lock       (ev_lock),
      .o_ev_loss       (ev_loss),
      .o_marker_beat   (marker_beat),
      .o_marker_valid  (marker_valid)
  );

  // partial-statistics compressor
  apz_pstat u_pstat (
      .i_clk          (i_clk),
      .i_rst_n        (dp_rst_n),
      .i_fe_valid     (fe_valid),
      .i_fe_data      (fe_data),
      .i_fe_erased    (fe_erased),
      .i_fe_absent    (fe_absent),
      .i_fe_beat      (fe_beat),
      .i_fe_sym_last  (fe_sym_last),
      .i_fe_cw_first  (fe_cw_first),
      .i_fe_cw_last   (fe_cw_last),
      .i_fe_commit    (fe_commit),
      .i_fe_desc      (fe_desc),
      .i_fe_discard   (fe_discard),
      .i_fe_lost      (fe_lost),
      .o_sym_valid    (sym_valid),
      .o_sym          (sym),
      .o_sym_cw_last  (sym_cw_last),
      .o_sym_absent   (sym_absent),
      .o_sym_ovf_count(sym_ovf_count),
      .o_ev_commit    (ps_commit),
      .o_ev_desc      (ps_desc),
      .o_ev_discard   (ps_discard),
      .o_ev_lost      (ps_lost)
  );

  // channel store
  apz_chstore u_chstore (
      .i_clk          (i_clk),
      .i_rst_n        (dp_rst_n),
      .i_cw_start     (cw_start),
      .i_sym_valid    (sym_valid),
      .i_sym          (sym),
      .i_sym_cw_last  (sym_cw_last),
      .i_sym_absent   (sym_absent),
      .i_sym_ovf_count(sym_ovf_count),
      .i_ev_commit    (ps_commit),
      .i_ev_desc      (ps_desc),
      .i_ev_discard   (ps_discard),
      .i_ev_lost      (ps_lost),
      .i_cw_lost      (fe_lost),
      .i_cw_discard   (fe_discard),
      .o_buf_free     (buf_free),
      .o_rdy_valid    (rdy_valid),
      .i_rdy_ready    (rdy_ready),
      .o_rdy_buf      (rdy_buf),
      .o_rdy_desc     (rdy_desc),
      .o_rdy_ovf_count(rdy_ovf_count),
      .o_rdy_sync_lost(rdy_sync_lost),
      .i_rel_valid    (rel_valid),
      .i_rel_buf      (rel_buf),
      .i_rd_valid     (ch_rd_valid),
      .i_rd_buf       (ch_rd_buf),
      .i_rd_row       (ch_rd_row),
      .o_rd_sym       (ch_rd_sym),
      .i_inj_arm      (ch_inj_arm),
      .i_inj_double   (ch_inj_double),
      .o_ecc_sec      (ch_ecc_sec),
      .o_ecc_ded      (ch_ecc_ded),
      .o_ecc_buf      (ch_ecc_buf)
  );

  // inner siso
  apz_inner_siso u_inner_siso (
      .i_clk        (i_clk),
      .i_rst_n      (dp_rst_n),
      .i_start      (in_start),
      .i_start_slot (in_slot),
      .i_start_buf  (in_buf),
      .i_start_desc (in_desc),
      .i_start_first(in_first),
      .i_cancel     (in_cancel),
      .o_busy       (in_busy),
      .o_done       (in_done),
      .o_ch_rd_valid(ch_rd_valid),
      .o_ch_rd_buf  (ch_rd_buf),
      .o_ch_rd_row  (ch_rd_row),
      .i_ch_rd_sym  (ch_rd_sym),
      .o_il_rd_valid(in_rd_valid),
      .o_il_rd_slot (in_rd_slot),
      .o_il_rd_mode (in_rd_mode),
      .o_il_rd_sym  (in_rd_sym),
      .i_il_rd_llr  (in_rd_llr),
      .o_il_wr_valid(in_wr_valid),
      .o_il_wr_slot (in_wr_slot),
      .o_il_wr_mode (in_wr_mode),
      .o_il_wr_sym  (in_wr_sym),
      .o_il_wr_mask (in_wr_mask),
      .o_il_wr_llr  (in_wr_llr)
  );

  // outer siso
  apz_outer_siso u_outer_siso (
      .i_clk        (i_clk),
      .i_rst_n      (dp_rst_n),
      .i_start      (out_start),
      .i_start_slot (out_slot),
      .i_start_dec  (out_dec),
      .i_start_desc (out_desc),
      .i_start_first(out_first),
      .i_cancel     (out_cancel),
      .o_busy       (out_busy),
      .o_done       (out_done),
      .o_ol_rd_valid(ol_rd_valid),
      .o_ol_rd_slot (ol_rd_slot),
      .o_ol_rd_rate (ol_rd_rate),
      .o_ol_rd_step (ol_rd_step),
      .i_ol_rd_llr  (ol_rd_llr),
      .i_ol_rd_pos  (ol_rd_pos),
      .i_ol_rd_use  (ol_rd_use),
      .o_ol_wr_valid(ol_wr_valid),
      .o_ol_wr_slot (ol_wr_slot),
      .o_ol_wr_pos  (ol_wr_pos),
      .o_ol_wr_mask (ol_wr_mask),
      .o_ol_wr_llr  (ol_wr_llr),
      .o_dec_valid  (dec_valid),
      .o_dec_buf    (dec_buf),
      .o_dec_step   (dec_step),
      .o_dec_bits   (dec_bits),
      .o_dec_use    (dec_use)
  );

  // extrinsic memory with its interleaver
  apz_ileave u_ileave (
      .i_clk        (i_clk),
      .i_rst_n      (dp_rst_n),
      .i_in_rd_valid(in_rd_valid),
      .i_in_rd_slot (in_rd_slot),
      .i_in_rd_mode (in_rd_mode),
      .i_in_rd_sym  (in_rd_sym),
      .o_in_rd_llr  (in_rd_llr),
      .i_in_wr_valid(in_wr_valid),
      .i_in_wr_slot (in_wr_slot),
      .i_in_wr_mode (in_wr_mode),
      .i_in_wr_sym  (in_wr_sym),
      .i_in_wr_mask (in_wr_mask),
      .i_in_wr_llr  (in_wr_llr),
      .i_ol_rd_valid(ol_rd_valid),
      .i_ol_rd_slot (ol_rd_slot),
      .i_ol_rd_rate (ol_rd_rate),
      .i_ol_rd_step (ol_rd_step),
      .o_ol_rd_llr  (ol_rd_llr),
      .o_ol_rd_pos  (ol_rd_pos),
      .o_ol_rd_use  (ol_rd_use),
      .i_ol_wr_valid(ol_wr_valid),
      .i_ol_wr_slot (ol_wr_slot),
      .i_ol_wr_pos  (ol_wr_pos),
      .i_ol_wr_mask (ol_wr_mask),
      .i_ol_wr_llr  (ol_wr_llr),
      .i_inj_arm    (il_inj_arm),
      .i_inj_double (il_inj_double),
      .o_ecc_sec    (il_ecc_sec),
      .o_ecc_ded    (il_ecc_ded),
      .o_ecc_slot   (il_ecc_slot)
  );

  // iteration controller
  apz_iterctl u_iterctl (
      .i_clk           (i_clk),
      .i_rst_n         (dp_rst_n),
      .i_rdy_valid     (rdy_valid),
      .o_rdy_ready     (rdy_ready),
      .i_rdy_buf       (rdy_buf),
      .i_rdy_desc      (rdy_desc),
      .i_rdy_ovf_count (rdy_ovf_count),
      .i_rdy_sync_lost (rdy_sync_lost),
      .o_rel_valid     (rel_valid),
      .o_rel_buf       (rel_buf),
      .i_ch_ecc_sec    (ch_ecc_sec),
      .i_ch_ecc_ded    (ch_ecc_ded),
      .i_ch_ecc_buf    (ch_ecc_buf),
      .i_il_ecc_sec    (il_ecc_sec),
      .i_il_ecc_ded    (il_ecc_ded),
      .i_il_ecc_slot   (il_ecc_slot),
      .o_in_start      (in_start),
      .o_in_slot       (in_slot),
      .o_in_buf        (in_buf),
      .o_in_desc       (in_desc),
      .o_in_first      (in_first),
      .o_in_cancel     (in_cancel),
      .i_in_busy       (in_busy),
      .i_in_done       (in_done),
      .o_out_start     (out_start),
      .o_out_slot      (out_slot),
      .o_out_dec       (out_dec),
      .o_out_desc      (out_desc),
      .o_out_first     (out_first),
      .o_out_cancel    (out_cancel),
      .i_out_busy      (out_busy),
      .i_out_done      (out_done),
      .i_dec_valid     (dec_valid),
      .i_dec_buf       (dec_buf),
      .i_dec_step      (dec_step),
      .i_dec_bits      (dec_bits),
      .i_dec_use       (dec_use),
      .o_cmp_valid     (cmp_valid),
      .i_cmp_ready     (cmp_ready),
      .o_cmp           (cmp),
      .i_dec_rd_valid  (dec_rd_valid),
      .i_dec_rd_buf    (dec_rd_buf),
      .i_dec_rd_word   (dec_rd_word),
      .o_dec_rd_data   (dec_rd_data),
      .i_dec_free_valid(dec_free_valid),
      .i_dec_free_buf  (dec_free_buf),
      .i_accept        (desc_take),
      .i_accept_job    (desc.job),
      .i_abort         (abort),
      .i_abort_job     (abort_job),
      .i_wdog_cycles   (cfg_wdog_cycles),
      .o_wdog_stuck    (wdog_stuck),
      .o_idle          (core_idle)
  );

  // a record taken by the dma counts as busy until its status write is answered
  assign idle = core_idle && !dma_busy;

  // output dma
  apz_dma u_dma (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_dp_rst_n         (dp_rst_n),
      .i_cfg_enable       (cfg_enable),
      .i_cfg_ring_base    (cfg_ring_base),
      .i_cfg_ring_entries (cfg_ring_entries),
      .i_cfg_ring_rd_idx  (cfg_ring_rd_idx),
      .i_cfg_bresp_timeout(cfg_bresp_timeout),
      .o_ring_wr_idx      (ring_wr_idx),
      .i_cmp_valid        (cmp_valid),
      .o_cmp_ready        (cmp_ready),
      .i_cmp              (cmp),
      .o_dec_rd_valid     (dec_rd_valid),
      .o_dec_rd_buf       (dec_rd_buf),
      .o_dec_rd_word      (dec_rd_word),
      .i_dec_rd_data      (dec_rd_data),
      .o_dec_free_valid   (dec_free_valid),
      .o_dec_free_buf     (dec_free_buf),
      .i_soft_req         (soft_req),
      .o_drained          (drained),
      .i_lost_valid       (lost_valid),
      .i_lost_upto        (lost_upto),
      .o_oldest_unreported(oldest_unreported),
      .o_m_awvalid        (o_m_awvalid),
      .i_m_awready        (i_m_awready),
      .o_m_awaddr         (o_m_awaddr),
      .o_m_awlen          (o_m_awlen),
      .o_m_awsize         (o_m_awsize),
      .o_m_awburst        (o_m_awburst),
      .o_m_awid           (o_m_awid),
      .o_m_awcache        (o_m_awcache),
      .o_m_awprot         (o_m_awprot),
      .o_m_wvalid         (o_m_wvalid),
      .i_m_wready         (i_m_wready),
      .o_m_wdata          (o_m_wdata),
      .o_m_wstrb          (o_m_wstrb),
      .o_m_wlast          (o_m_wlast),
      .i_m_bvalid         (i_m_bvalid),
      .o_m_bready         (o_m_bready),
      .i_m_bresp          (i_m_bresp),
      .i_m_bid            (i_m_bid),
      .o_busy             (dma_busy),
      .o_halted           (halted),
      .o_ev_record        (ev_record),
      .o_ev_axi_err       (ev_axi_err),
      .o_ev_timeout       (ev_timeout)
  );

  if ((N_APERTURE < 1) || (N_APERTURE > N_APERTURE_MAX)) begin : g_params_check
    $error("apz_scppm: N_APERTURE out of range");
  end

`ifndef SYNTHESIS
  a_bready_high :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_m_bready)
  else $error("apz_scppm: write responses refused");

  // a beat on offer when a soft reset begins is held until it is taken
  a_tx_idle_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !dp_rst_n && o_tx_tvalid |-> $past(
      o_tx_tvalid && !i_tx_tready
  ) && $stable(
      o_tx_tdata
  ))
  else $error("apz_scppm: tx stream active in datapath reset");

  a_inputs_refused_in_reset :
  assert property (@(posedge i_clk) !dp_rst_n |-> (o_ap_tready == '0) && !o_data_tready)
  else $error("apz_scppm: input ready in datapath reset");

  a_loopback_stable_while_encoding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) enc_tvalid |=> $stable(cfg_loopback))
  else $error("apz_scppm: loopback changed while the encoder streams");
`endif

endmodule
