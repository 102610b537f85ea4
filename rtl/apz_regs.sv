module apz_regs
  import apz_pkg::*;
  import apz_regs_pkg::*;
#(
    parameter int unsigned N_APERTURE = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // apb4 slave
    input  logic              i_apb_psel,
    input  logic              i_apb_penable,
    input  logic              i_apb_pwrite,
    input  logic [APB_AW-1:0] i_apb_paddr,
    input  logic [      31:0] i_apb_pwdata,
    input  logic [       3:0] i_apb_pstrb,
    input  logic [       2:0] i_apb_pprot,
    output logic              o_apb_pready,
    output logic [      31:0] o_apb_prdata,
    output logic              o_apb_pslverr,
    output logic              o_irq,

    // control
    output logic o_cfg_enable,
    output logic o_cfg_loopback,

    // job manager
    output logic        o_job_push,
    output job_cfg_t    o_job_cfg,
    input  logic        i_job_push_ready,
    output logic        o_job_flush,
    output logic        o_job_abort,
    output job_t        o_job_abort_id,
    output logic        o_soft_start,
    input  job_status_t i_job_status,
    input  logic        i_ev_job_end,
    input  logic        i_ev_soft_done,

    // ingest
    output mode_thr_t                o_cfg_acq_thr,
    output mode_thr_t                o_cfg_lock_thr,
    output logic        [LOSS_W-1:0] o_cfg_loss_count,
    input  sync_state_e              i_sync_state,
    input  logic                     i_ev_drop_cw,
    input  logic                     i_ev_drop_beat,
    input  logic                     i_ev_lock,
    input  logic                     i_ev_loss,

    // iteration controller
    output logic       [31:0] o_wdog_cycles,
    input  logic              i_wdog_stuck,
    input  logic              i_idle,
    input  logic              i_cmp_valid,
    input  logic              i_cmp_ready,
    input  cw_result_t        i_cmp,

    // error injection and ecc events
    output logic o_ch_inj_arm,
    output logic o_ch_inj_double,
    output logic o_il_inj_arm,
    output logic o_il_inj_double,
    input  logic i_ch_ecc_sec,
    input  logic i_ch_ecc_ded,
    input  logic i_il_ecc_sec,
    input  logic i_il_ecc_ded,

    // output dma
    output logic [   RING_AW-1:0] o_cfg_ring_base,
    output logic [RING_IDX_W-1:0] o_cfg_ring_entries,
    output logic [RING_IDX_W-1:0] o_cfg_ring_rd_idx,
    output logic [          31:0] o_cfg_bresp_timeout,
    input  logic [RING_IDX_W-1:0] i_ring_wr_idx,
    input  seq_t                  i_oldest_unreported,
    input  logic                  i_halted,
    input  logic                  i_ev_record,
    input  logic                  i_ev_axi_err,
    input  logic                  i_ev_timeout,

    // encoder
    output logic   o_enc_enable,
    output mode_e  o_enc_mode,
    output rate_e  o_enc_rate,
    output count_t o_enc_pulse,
    input  logic   i_ev_enc_frame,
    input  logic   i_ev_enc_len_err,

    // aperture combiner and alignment
    output logic                           o_ap_restart,
    output ap_mask_t                       o_ap_enable,
    output ap_delay_t [N_APERTURE_MAX-1:0] o_ap_delay,
    input  ap_mask_t                       i_ap_absent_now,
    input  ap_mask_t                       i_ev_ap_late,
    input  ap_mask_t                       i_ev_ap_absent,
    input  ap_mask_t                       i_ev_ap_absent_run,
    input  beat_num_t                      i_marker_beat,
    input  logic                           i_marker_valid
);

  localparam int unsigned CNT_IDX_W = 5;
  localparam int unsigned AP_IDX_W = $clog2(N_APERTURE_MAX);

  // apb phases
  logic                             setup;
  logic                             access;
  logic                             wr;

  // address decode
  logic                             sel_ctrl;
  logic                             sel_irq_status;
  logic                             sel_irq_enable;
  logic                             sel_job_cfg;
  logic                             sel_job_llr;
  logic                             sel_job_llr_ap;
  logic          [    AP_IDX_W-1:0] job_llr_ap;
  logic                             sel_job_count;
  logic                             sel_job_cmd;
  logic                             sel_sync_cfg;
  logic                             sel_sync_acq;
  logic                             sel_sync_lock;
  logic                             sel_wdog;
  logic                             sel_bresp;
  logic                             sel_inj;
  logic                             sel_ring_base_lo;
  logic                             sel_ring_base_hi;
  logic                             sel_ring_entries;
  logic                             sel_ring_rd_idx;
  logic                             sel_enc_ctrl;
  logic                             sel_counter;
  logic          [   CNT_IDX_W-1:0] counter_idx;
  logic                             mapped;
  logic                             read_only;
  logic                             ap_mapped;
  logic                             ap_read_only;
  logic          [            31:0] ap_rdata;
  logic          [      APB_AW-1:0] word_addr;
  logic          [            31:0] wmask;

  // register fields
  logic                             enable_r;
  logic                             loopback_r;
  logic          [       N_IRQ-1:0] irq_status_r;
  logic          [       N_IRQ-1:0] irq_enable_r;
  logic                             irq_r;
  job_cfg_t                         job_r;
  mode_thr_t                        acq_thr_r;
  mode_thr_t                        lock_thr_r;
  logic          [      LOSS_W-1:0] loss_count_r;
  logic          [            31:0] wdog_cycles_r;
  logic          [            31:0] bresp_timeout_r;
  logic          [31:RING_BASE_LSB] ring_base_lo_r;
  logic          [             7:0] ring_base_hi_r;
  logic          [  RING_IDX_W-1:0] ring_entries_r;
  logic          [  RING_IDX_W-1:0] ring_rd_idx_r;
  logic                             enc_enable_r;
  mode_e                            enc_mode_r;
  rate_e                            enc_rate_r;
  count_t                           enc_pulse_r;
  logic                             ch_inj_arm_r;
  logic                             il_inj_arm_r;
  logic                             inj_double_r;

  // register images as read
  logic          [            31:0] img_params;
  logic          [            31:0] img_ctrl;
  logic          [            31:0] img_status;
  job_cfg_reg_t                     img_job_cfg;
  job_llr_reg_t                     img_job_llr;
  job_llr_reg_t                     img_job_llr_ap;
  logic          [            31:0] img_job_status;
  sync_cfg_reg_t                    img_sync_cfg;
  sync_thr_reg_t                    img_sync_acq;
  sync_thr_reg_t                    img_sync_lock;
  logic          [            31:0] img_ring_base_lo;
  enc_ctrl_reg_t                    img_enc_ctrl;
  // reserved bits of the merged write images are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [            31:0] new_ctrl;
  job_cfg_reg_t                     new_job_cfg;
  job_llr_reg_t                     new_job_llr;
  job_llr_reg_t                     new_job_llr_ap;
  logic          [            31:0] new_job_count;
  sync_cfg_reg_t                    new_sync_cfg;
  sync_thr_reg_t                    new_sync_acq;
  sync_thr_reg_t                    new_sync_lock;
  logic          [            31:0] new_ring_base_lo;
  enc_ctrl_reg_t                    new_enc_ctrl;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [            31:0] cmd_data;
  logic          [            31:0] rdata;
  logic          [            31:0] rdata_r;

  // job commands
  logic                             push_req;
  logic                             limit_ok;
  logic                             push_refused;

  // events
  logic                             cmp_fire;
  logic          [       N_IRQ-1:0] irq_event;
  logic          [  N_COUNTERS-1:0] counter_event;
  logic          [  N_COUNTERS-1:0] counter_clear;
  logic          [   COUNTER_W-1:0] counter_r        [N_COUNTERS];

  // threshold register images
  function automatic sync_thr_reg_t thr_image(input mode_thr_t thr);
    sync_thr_reg_t image;
    for (int m = 0; m < $size(thr); m++) begin
      image[m].rsvd = '0;
      image[m].thr  = thr[m];
    end
    return image;
  endfunction

  function automatic mode_thr_t thr_fields(input sync_thr_reg_t image);
    mode_thr_t thr;
    for (int m = 0; m < $size(thr); m++) thr[m] = image[m].thr;
    return thr;
  endfunction

  logic apb_pready_r;

  // apb phases, no wait states except for an access that waits out the hard reset
  assign setup = i_apb_psel && !i_apb_penable;
  assign access = i_apb_psel && i_apb_penable && apb_pready_r;
  assign wr = access && i_apb_pwrite;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) apb_pready_r <= 1'b0;
    else apb_pready_r <= 1'b1;
  end

  assign o_apb_pready = apb_pready_r;

  // address decode
  assign word_addr = {i_apb_paddr[APB_AW-1:2], 2'b00};
  assign sel_ctrl = (word_addr == ADDR_CTRL);
  assign sel_irq_status = (word_addr == ADDR_IRQ_STATUS);
  assign sel_irq_enable = (word_addr == ADDR_IRQ_ENABLE);
  assign sel_job_cfg = (word_addr == ADDR_JOB_CFG);
  assign sel_job_llr = (word_addr == ADDR_JOB_LLR);
  assign job_llr_ap = word_addr[AP_IDX_W+1:2];
  assign sel_job_llr_ap = (word_addr[APB_AW-1:AP_IDX_W+2] ==
      ADDR_JOB_LLR_AP_BASE[APB_AW-1:AP_IDX_W+2]) && (job_llr_ap != '0);
  assign sel_job_count = (word_addr == ADDR_JOB_COUNT);
  assign sel_job_cmd = (word_addr == ADDR_JOB_CMD);
  assign sel_sync_cfg = (word_addr == ADDR_SYNC_CFG);
  assign sel_sync_acq = (word_addr == ADDR_SYNC_ACQ);
  assign sel_sync_lock = (word_addr == ADDR_SYNC_LOCK);
  assign sel_wdog = (word_addr == ADDR_WDOG_CYCLES);
  assign sel_bresp = (word_addr == ADDR_BRESP_TIMEOUT);
  assign sel_inj = (word_addr == ADDR_INJ_CMD);
  assign sel_ring_base_lo = (word_addr == ADDR_RING_BASE_LO);
  assign sel_ring_base_hi = (word_addr == ADDR_RING_BASE_HI);
  assign sel_ring_entries = (word_addr == ADDR_RING_ENTRIES);
  assign sel_ring_rd_idx = (word_addr == ADDR_RING_RD_IDX);
  assign sel_enc_ctrl = (word_addr == ADDR_ENC_CTRL);
  assign counter_idx = word_addr[CNT_IDX_W+1:2];
  assign sel_counter = (word_addr[APB_AW-1:8] == ADDR_CNT_BASE[APB_AW-1:8]) &&
      !word_addr[CNT_IDX_W+2] && (counter_idx < CNT_IDX_W'(N_COUNTERS));

  assign read_only = (word_addr == ADDR_ID) || (word_addr == ADDR_PARAMS) ||
      (word_addr == ADDR_STATUS) || (word_addr == ADDR_JOB_STATUS) ||
      (word_addr == ADDR_JOB_ACCEPTED) || (word_addr == ADDR_NEXT_SEQ) ||
      (word_addr == ADDR_OLDEST_SEQ) || (word_addr == ADDR_RING_WR_IDX) || ap_read_only;
  assign mapped = read_only || sel_ctrl || sel_irq_status || sel_irq_enable || sel_job_cfg ||
      sel_job_llr || sel_job_count || sel_job_cmd || sel_sync_cfg || sel_sync_acq ||
      sel_sync_lock || sel_wdog || sel_bresp || sel_inj || sel_ring_base_lo || sel_ring_base_hi ||
      sel_ring_entries || sel_ring_rd_idx || sel_enc_ctrl || sel_counter || sel_job_llr_ap ||
      ap_mapped;

  assign wmask = {
    {8{i_apb_pstrb[3]}}, {8{i_apb_pstrb[2]}}, {8{i_apb_pstrb[1]}}, {8{i_apb_pstrb[0]}}
  };
  assign cmd_data = i_apb_pwdata & wmask;

  // register images
  assign img_params = {
    2'b00, 6'(WIN_LEN), 3'b000, 5'(N_OUTER), 4'(N_APERTURE), 4'(SM_W), 4'(LLR_W), 4'(NZ_MAX)
  };
  assign img_ctrl = {29'b0, i_job_status.soft_busy, loopback_r, enable_r};
  assign img_status = {
    24'b0,
    i_job_status.count != 2'd0,
    i_job_status.soft_busy,
    i_halted,
    !i_idle,
    2'b00,
    i_sync_state
  };
  assign img_job_cfg = '{
          job: job_r.job,
          iter_limit: job_r.iter_limit,
          early_stop: job_r.early_stop,
          rate: job_r.rate,
          mode: job_r.mode,
          default: '0
      };
  assign img_job_llr = '{erase: job_r.erase[0], scale: job_r.scale[0], default: '0};
  assign img_job_llr_ap = '{
          erase: job_r.erase[job_llr_ap],
          scale: job_r.scale[job_llr_ap],
          default: '0
      };
  assign img_job_status = {
    5'b0,
    i_job_status.ended,
    i_job_status.last_end,
    i_job_status.last_job,
    i_job_status.head_job,
    6'b0,
    i_job_status.count
  };
  assign img_sync_cfg = '{loss_count: loss_count_r, default: '0};
  assign img_sync_acq = thr_image(acq_thr_r);
  assign img_sync_lock = thr_image(lock_thr_r);
  assign img_ring_base_lo = {ring_base_lo_r, 11'b0};
  assign img_enc_ctrl = '{
          pulse: enc_pulse_r,
          rate: enc_rate_r,
          mode: enc_mode_r,
          enable: enc_enable_r,
          default: '0
      };

  assign new_ctrl = (img_ctrl & ~wmask) | cmd_data;
  assign new_job_cfg = (img_job_cfg & ~wmask) | cmd_data;
  assign new_job_llr = (img_job_llr & ~wmask) | cmd_data;
  assign new_job_llr_ap = (img_job_llr_ap & ~wmask) | cmd_data;
  assign new_job_count = (job_r.count & ~wmask) | cmd_data;
  assign new_sync_cfg = (img_sync_cfg & ~wmask) | cmd_data;
  assign new_sync_acq = (img_sync_acq & ~wmask) | cmd_data;
  assign new_sync_lock = (img_sync_lock & ~wmask) | cmd_data;
  assign new_ring_base_lo = (img_ring_base_lo & ~wmask) | cmd_data;
  assign new_enc_ctrl = (img_enc_ctrl & ~wmask) | cmd_data;

  // read mux, sampled in the setup phase
  always_comb begin
    rdata = '0;
    case (word_addr)
      ADDR_ID: rdata = ID_VALUE;
      ADDR_PARAMS: rdata = img_params;
      ADDR_CTRL: rdata = img_ctrl;
      ADDR_STATUS: rdata = img_status;
      ADDR_IRQ_STATUS: rdata = 32'(irq_status_r);
      ADDR_IRQ_ENABLE: rdata = 32'(irq_enable_r);
      ADDR_JOB_CFG: rdata = img_job_cfg;
      ADDR_JOB_LLR: rdata = img_job_llr;
      ADDR_JOB_COUNT: rdata = job_r.count;
      ADDR_JOB_STATUS: rdata = img_job_status;
      ADDR_JOB_ACCEPTED: rdata = i_job_status.accepted;
      ADDR_NEXT_SEQ: rdata = 32'(i_job_status.next_seq);
      ADDR_OLDEST_SEQ: rdata = 32'(i_oldest_unreported);
      ADDR_SYNC_CFG: rdata = img_sync_cfg;
      ADDR_SYNC_ACQ: rdata = img_sync_acq;
      ADDR_SYNC_LOCK: rdata = img_sync_lock;
      ADDR_WDOG_CYCLES: rdata = wdog_cycles_r;
      ADDR_BRESP_TIMEOUT: rdata = bresp_timeout_r;
      ADDR_RING_BASE_LO: rdata = img_ring_base_lo;
      ADDR_RING_BASE_HI: rdata = 32'(ring_base_hi_r);
      ADDR_RING_ENTRIES: rdata = 32'(ring_entries_r);
      ADDR_RING_RD_IDX: rdata = 32'(ring_rd_idx_r);
      ADDR_RING_WR_IDX: rdata = 32'(i_ring_wr_idx);
      ADDR_ENC_CTRL: rdata = img_enc_ctrl;
      default: begin
        if (sel_counter) begin
          rdata = counter_r[counter_idx];
        end
        if (sel_job_llr_ap) begin
          rdata = img_job_llr_ap;
        end
        if (ap_mapped) begin
          rdata = ap_rdata;
        end
      end
    endcase
  end

  // a read held over from the hard reset samples the reset values in its last waiting cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rdata_r <= '0;
    end else if (setup || !apb_pready_r) begin
      rdata_r <= rdata;
    end
  end

  assign o_apb_prdata = (access && !i_apb_pwrite) ? rdata_r : '0;

  // job commands
  assign limit_ok = (job_r.iter_limit != '0) && (job_r.iter_limit <= ITER_W'(ITER_LIMIT_MAX));
  assign push_req = wr && sel_job_cmd && cmd_data[JOB_CMD_PUSH_BIT];
  assign push_refused = push_req && !(i_job_push_ready && limit_ok);
  assign o_job_push = push_req && !push_refused;
  assign o_job_cfg = job_r;
  assign o_job_flush = wr && sel_job_cmd && cmd_data[JOB_CMD_FLUSH_BIT];
  assign o_job_abort = wr && sel_job_cmd && cmd_data[JOB_CMD_ABORT_BIT];
  assign o_job_abort_id = cmd_data[JOB_CMD_ABORT_JOB_LSB+:JOB_W];
  assign o_soft_start = wr && sel_ctrl && cmd_data[CTRL_SOFT_RESET_BIT];

  assign o_apb_pslverr = access && (!mapped || (i_apb_pwrite && read_only) || push_refused);

  // settings
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r         <= 1'b0;
      loopback_r       <= 1'b0;
      irq_enable_r     <= '0;
      job_r.job        <= '0;
      job_r.mode       <= MODE_M16;
      job_r.rate       <= RATE_1_2;
      job_r.iter_limit <= ITER_LIMIT_RESET;
      job_r.early_stop <= 1'b1;
      for (int a = 0; a < N_APERTURE_MAX; a++) begin
        job_r.scale[a] <= (a < N_APERTURE) ? SCALE_RESET : '0;
        job_r.erase[a] <= (a < N_APERTURE) ? ERASE_RESET : '0;
      end
      job_r.count     <= '0;
      acq_thr_r       <= ACQ_THR_RESET;
      lock_thr_r      <= LOCK_THR_RESET;
      loss_count_r    <= LOSS_COUNT_RESET;
      wdog_cycles_r   <= WDOG_CYCLES_RESET;
      bresp_timeout_r <= BRESP_TIMEOUT_RESET;
      ring_base_lo_r  <= '0;
      ring_base_hi_r  <= '0;
      ring_entries_r  <= RING_ENTRIES_RESET;
      ring_rd_idx_r   <= '0;
      enc_enable_r    <= 1'b0;
      enc_mode_r      <= MODE_M16;
      enc_rate_r      <= RATE_1_2;
      enc_pulse_r     <= PULSE_RESET;
    end else if (wr) begin
      if (sel_ctrl) begin
        enable_r   <= new_ctrl[CTRL_ENABLE_BIT];
        loopback_r <= new_ctrl[CTRL_LOOPBACK_BIT];
      end
      if (sel_irq_enable) begin
        irq_enable_r <= (irq_enable_r & ~wmask[N_IRQ-1:0]) | cmd_data[N_IRQ-1:0];
      end
      if (sel_job_cfg) begin
        job_r.mode       <= new_job_cfg.mode;
        job_r.rate       <= new_job_cfg.rate;
        job_r.early_stop <= new_job_cfg.early_stop;
        job_r.iter_limit <= new_job_cfg.iter_limit;
        job_r.job        <= new_job_cfg.job;
      end
      if (sel_job_llr) begin
        job_r.scale[0] <= new_job_llr.scale;
        job_r.erase[0] <= new_job_llr.erase;
      end
      if (sel_job_llr_ap && (32'(job_llr_ap) < N_APERTURE)) begin
        job_r.scale[job_llr_ap] <= new_job_llr_ap.scale;
        job_r.erase[job_llr_ap] <= new_job_llr_ap.erase;
      end
      if (sel_job_count) begin
        job_r.count <= new_job_count;
      end
      if (sel_sync_cfg) begin
        loss_count_r <= new_sync_cfg.loss_count;
      end
      if (sel_sync_acq) begin
        acq_thr_r <= thr_fields(new_sync_acq);
      end
      if (sel_sync_lock) begin
        lock_thr_r <= thr_fields(new_sync_lock);
      end
      if (sel_wdog) begin
        wdog_cycles_r <= (wdog_cycles_r & ~wmask) | cmd_data;
      end
      if (sel_bresp) begin
        bresp_timeout_r <= (bresp_timeout_r & ~wmask) | cmd_data;
      end
      if (sel_ring_base_lo) begin
        ring_base_lo_r <= new_ring_base_lo[31:RING_BASE_LSB];
      end
      if (sel_ring_base_hi) begin
        ring_base_hi_r <= (ring_base_hi_r & ~wmask[7:0]) | cmd_data[7:0];
      end
      if (sel_ring_entries) begin
        ring_entries_r <= (ring_entries_r & ~wmask[15:0]) | cmd_data[15:0];
      end
      if (sel_ring_rd_idx) begin
        ring_rd_idx_r <= (ring_rd_idx_r & ~wmask[15:0]) | cmd_data[15:0];
      end
      if (sel_enc_ctrl) begin
        enc_enable_r <= new_enc_ctrl.enable;
        enc_mode_r   <= new_enc_ctrl.mode;
        enc_rate_r   <= new_enc_ctrl.rate;
        enc_pulse_r  <= new_enc_ctrl.pulse;
      end
    end
  end

  // error injection pulses, an arm written during a soft reset is lost
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ch_inj_arm_r <= 1'b0;
      il_inj_arm_r <= 1'b0;
      inj_double_r <= 1'b0;
    end else begin
      ch_inj_arm_r <= wr && sel_inj && cmd_data[INJ_CHSTORE_BIT] && !i_job_status.soft_busy;
      il_inj_arm_r <= wr && sel_inj && cmd_data[INJ_EXTR_BIT] && !i_job_status.soft_busy;
      if (wr && sel_inj) begin
        inj_double_r <= cmd_data[INJ_DOUBLE_BIT];
      end
    end
  end

  assign o_ch_inj_arm = ch_inj_arm_r;
  assign o_il_inj_arm = il_inj_arm_r;
  assign o_ch_inj_double = inj_double_r;
  assign o_il_inj_double = inj_double_r;

  // interrupts, an event beats a clear in the same cycle
  assign irq_event[IRQ_RECORD] = i_ev_record;
  assign irq_event[IRQ_JOB_END] = i_ev_job_end;
  assign irq_event[IRQ_JOB_REJECT] = push_refused;
  assign irq_event[IRQ_LOCK] = i_ev_lock;
  assign irq_event[IRQ_LOSS] = i_ev_loss;
  assign irq_event[IRQ_DROP] = i_ev_drop_cw;
  assign irq_event[IRQ_ECC_SEC] = i_ch_ecc_sec || i_il_ecc_sec;
  assign irq_event[IRQ_ECC_DED] = i_ch_ecc_ded || i_il_ecc_ded;
  assign irq_event[IRQ_AXI_ERR] = i_ev_axi_err;
  assign irq_event[IRQ_TIMEOUT] = i_ev_timeout;
  assign irq_event[IRQ_WDOG_STUCK] = i_wdog_stuck;
  assign irq_event[IRQ_SOFT_DONE] = i_ev_soft_done;
  assign irq_event[IRQ_ENC_LEN_ERR] = i_ev_enc_len_err;
  assign irq_event[IRQ_AP_ABSENT] = |i_ev_ap_absent_run;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      if (wr && sel_irq_status) begin
        irq_status_r <= (irq_status_r & ~cmd_data[N_IRQ-1:0]) | irq_event;
      end else begin
        irq_status_r <= irq_status_r | irq_event;
      end
      irq_r <= |(irq_status_r & irq_enable_r);
    end
  end

  assign o_irq = irq_r;

  // error counters
  assign cmp_fire = i_cmp_valid && i_cmp_ready;
  assign counter_event[CNT_DROP_CW] = i_ev_drop_cw;
  assign counter_event[CNT_DROP_BEAT] = i_ev_drop_beat;
  assign counter_event[CNT_LOCK] = i_ev_lock;
  assign counter_event[CNT_LOCK_LOSS] = i_ev_loss;
  assign counter_event[CNT_CH_SEC] = i_ch_ecc_sec;
  assign counter_event[CNT_CH_DED] = i_ch_ecc_ded;
  assign counter_event[CNT_EXT_SEC] = i_il_ecc_sec;
  assign counter_event[CNT_EXT_DED] = i_il_ecc_ded;
  assign counter_event[CNT_OVF_CW] = cmp_fire && (i_cmp.ovf_count != '0);
  assign counter_event[CNT_GOOD] = cmp_fire && i_cmp.good;
  assign counter_event[CNT_FAILED] = cmp_fire && !i_cmp.good;
  assign counter_event[CNT_WDOG] = cmp_fire && i_cmp.watchdog;
  assign counter_event[CNT_RECORDS] = i_ev_record;
  assign counter_event[CNT_ENC_FRAMES] = i_ev_enc_frame;
  assign counter_event[CNT_ENC_LEN_ERR] = i_ev_enc_len_err;
  assign counter_event[CNT_AXI_ERR] = i_ev_axi_err;
  assign counter_event[CNT_BRESP_TIMEOUT] = i_ev_timeout;

  for (genvar c = 0; c < N_COUNTERS; c++) begin : g_counter
    assign counter_clear[c] = wr && sel_counter && (counter_idx == CNT_IDX_W'(c));

    apz_regs_counter #(
        .WIDTH(COUNTER_W)
    ) u_counter (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_event(counter_event[c]),
        .i_clear(counter_clear[c]),
        .o_count(counter_r[c])
    );
  end

  // aperture registers and counters
  apz_regs_ap #(
      .N_APERTURE(N_APERTURE)
  ) u_ap (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_wr          (wr),
      .i_word_addr   (word_addr),
      .i_wmask       (wmask),
      .i_wdata       (cmd_data),
      .o_mapped      (ap_mapped),
      .o_read_only   (ap_read_only),
      .o_rdata       (ap_rdata),
      .o_restart     (o_ap_restart),
      .o_enable      (o_ap_enable),
      .o_delay       (o_ap_delay),
      .i_absent_now  (i_ap_absent_now),
      .i_ev_late     (i_ev_ap_late),
      .i_ev_absent   (i_ev_ap_absent),
      .i_marker_beat (i_marker_beat),
      .i_marker_valid(i_marker_valid)
  );

  // settings out
  assign o_cfg_enable = enable_r;
  assign o_cfg_loopback = loopback_r;
  assign o_cfg_acq_thr = acq_thr_r;
  assign o_cfg_lock_thr = lock_thr_r;
  assign o_cfg_loss_count = loss_count_r;
  assign o_wdog_cycles = wdog_cycles_r;
  assign o_cfg_ring_base = {ring_base_hi_r, ring_base_lo_r, 11'b0};
  assign o_cfg_ring_entries = ring_entries_r;
  assign o_cfg_ring_rd_idx = ring_rd_idx_r;
  assign o_cfg_bresp_timeout = bresp_timeout_r;
  assign o_enc_enable = enc_enable_r;
  assign o_enc_mode = enc_mode_r;
  assign o_enc_rate = enc_rate_r;
  assign o_enc_pulse = enc_pulse_r;

  // pprot carries no meaning here, and only the listed result fields are counted
  logic unused_inputs;
  assign unused_inputs = ^{i_apb_pprot, i_cmp.desc, i_cmp.iters, i_cmp.crc_ok, i_cmp.ecc_sec,
      i_cmp.ecc_ded, i_cmp.aborted, i_cmp.sync_lost, i_cmp.has_data, i_cmp.decbuf};

`ifndef SYNTHESIS
  logic              setup_prev_r;
  logic [APB_AW-1:0] paddr_prev_r;
  logic              pwrite_prev_r;
  logic [      31:0] pwdata_prev_r;
  logic [       3:0] pstrb_prev_r;
  logic              irq_pending_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_prev_r       <= 1'b0;
      irq_pending_prev_r <= 1'b0;
    end else begin
      setup_prev_r       <= setup;
      irq_pending_prev_r <= |(irq_status_r & irq_enable_r);
    end
    paddr_prev_r  <= i_apb_paddr;
    pwrite_prev_r <= i_apb_pwrite;
    pwdata_prev_r <= i_apb_pwdata;
    pstrb_prev_r  <= i_apb_pstrb;
  end

  // apb protocol
  a_enable_needs_sel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apb_penable |-> i_apb_psel);
  a_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup |=> access);
  a_access_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access |-> setup_prev_r || $past(
      i_apb_psel && i_apb_penable && !apb_pready_r
  ));
  a_stable_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    access |-> (i_apb_paddr == paddr_prev_r) && (i_apb_pwrite == pwrite_prev_r));
  a_wdata_stable_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    access && i_apb_pwrite |-> (i_apb_pwdata == pwdata_prev_r) && (i_apb_pstrb == pstrb_prev_r));
  a_read_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    access && !i_apb_pwrite |-> (i_apb_pstrb == '0));
  a_err_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_apb_pslverr |-> access);

  // commands and interrupt
  a_push_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_push |-> i_job_push_ready);
  a_irq_follows_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == irq_pending_prev_r);
`endif

  if (!PARAMS_OK || (N_APERTURE < 1) || (N_APERTURE > N_APERTURE_MAX)) begin : g_params_check
    $error("apz_regs: build parameters out of range");
  end

endmodule
