`timescale 1ns / 1ps

module tb_regs #(
    parameter int unsigned N_APERTURE = 4
);

  import apz_pkg::*;
  import apz_regs_pkg::*;

  localparam int unsigned PERIOD = 10;
  localparam int unsigned MAX_CYCLES = 200000;
  localparam int unsigned DRAIN_DELAY = 7;

  // register map as written in the interface specification
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_PARAMS = 12'h004;
  localparam logic [11:0] A_CTRL = 12'h008;
  localparam logic [11:0] A_STATUS = 12'h00C;
  localparam logic [11:0] A_IRQ_STATUS = 12'h010;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] A_JOB_CFG = 12'h020;
  localparam logic [11:0] A_JOB_LLR = 12'h024;
  localparam logic [11:0] A_JOB_COUNT = 12'h028;
  localparam logic [11:0] A_JOB_CMD = 12'h02C;
  localparam logic [11:0] A_JOB_STATUS = 12'h030;
  localparam logic [11:0] A_JOB_ACCEPTED = 12'h034;
  localparam logic [11:0] A_NEXT_SEQ = 12'h038;
  localparam logic [11:0] A_OLDEST_SEQ = 12'h03C;
  localparam logic [11:0] A_SYNC_CFG = 12'h040;
  localparam logic [11:0] A_WDOG = 12'h044;
  localparam logic [11:0] A_BRESP = 12'h048;
  localparam logic [11:0] A_INJ_CMD = 12'h04C;
  localparam logic [11:0] A_RING_BASE_LO = 12'h050;
  localparam logic [11:0] A_RING_BASE_HI = 12'h054;
  localparam logic [11:0] A_RING_ENTRIES = 12'h058;
  localparam logic [11:0] A_RING_RD_IDX = 12'h05C;
  localparam logic [11:0] A_RING_WR_IDX = 12'h060;
  localparam logic [11:0] A_SYNC_ACQ = 12'h064;
  localparam logic [11:0] A_SYNC_LOCK = 12'h068;
  localparam logic [11:0] A_ENC_CTRL = 12'h070;
  localparam logic [11:0] A_CNT_FIRST = 12'h100;
  localparam int unsigned NUM_CNT = 17;
  localparam logic [11:0] A_AP_CTRL = 12'h080;
  localparam logic [11:0] A_AP_STATUS = 12'h084;
  localparam logic [11:0] A_MARKER_BEAT = 12'h088;
  localparam logic [11:0] A_AP_DELAY0 = 12'h090;
  localparam logic [11:0] A_JOB_LLR_AP0 = 12'h0A0;
  localparam logic [11:0] A_AP_ABSENT_CNT0 = 12'h150;
  localparam logic [11:0] A_AP_LATE_CNT0 = 12'h160;

  localparam int unsigned NUM_RW = 15;
  localparam logic [11:0] RW_ADDR[NUM_RW] = '{
      A_IRQ_ENABLE,
      A_JOB_CFG,
      A_JOB_LLR,
      A_JOB_COUNT,
      A_SYNC_CFG,
      A_WDOG,
      A_BRESP,
      A_RING_BASE_LO,
      A_RING_BASE_HI,
      A_RING_ENTRIES,
      A_RING_RD_IDX,
      A_ENC_CTRL,
      A_CTRL,
      A_SYNC_ACQ,
      A_SYNC_LOCK
  };
  localparam logic [31:0] RW_MASK[NUM_RW] = '{
      32'h0000_3FFF,
      32'hFF00_1F33,
      32'h0FFF_00FF,
      32'hFFFF_FFFF,
      32'h000F_0000,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_F800,
      32'h0000_00FF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h0000_F131,
      32'h0000_0003,
      32'h3F3F_3F3F,
      32'h3F3F_3F3F
  };
  localparam logic [31:0] RW_RESET[NUM_RW] = '{
      32'h0000_0000,
      32'h0000_0820,
      32'h0028_0010,
      32'h0000_0000,
      32'h0003_0000,
      32'h0004_0000,
      32'h0010_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0010,
      32'h0000_0000,
      32'h0000_1000,
      32'h0000_0000,
      32'h0B0C_0E10,
      32'h0809_0A0D
  };

  localparam int unsigned NUM_RO = 10;
  localparam logic [11:0] RO_ADDR[NUM_RO] = '{
      A_ID,
      A_PARAMS,
      A_STATUS,
      A_JOB_STATUS,
      A_JOB_ACCEPTED,
      A_NEXT_SEQ,
      A_OLDEST_SEQ,
      A_RING_WR_IDX,
      A_AP_STATUS,
      A_MARKER_BEAT
  };

  // interrupt bits
  localparam int unsigned I_RECORD = 0;
  localparam int unsigned I_JOB_END = 1;
  localparam int unsigned I_JOB_REJECT = 2;
  localparam int unsigned I_LOCK = 3;
  localparam int unsigned I_LOSS = 4;
  localparam int unsigned I_DROP = 5;
  localparam int unsigned I_ECC_SEC = 6;
  localparam int unsigned I_ECC_DED = 7;
  localparam int unsigned I_AXI_ERR = 8;
  localparam int unsigned I_TIMEOUT = 9;
  localparam int unsigned I_WDOG_STUCK = 10;
  localparam int unsigned I_SOFT_DONE = 11;
  localparam int unsigned I_ENC_LEN_ERR = 12;
  localparam int unsigned I_AP_ABSENT = 13;

  // unit event sources driven by the testbench
  localparam int unsigned NUM_EV = 18;
  localparam int unsigned E_DROP_CW = 0;
  localparam int unsigned E_DROP_BEAT = 1;
  localparam int unsigned E_LOCK = 2;
  localparam int unsigned E_LOSS = 3;
  localparam int unsigned E_CH_SEC = 4;
  localparam int unsigned E_CH_DED = 5;
  localparam int unsigned E_IL_SEC = 6;
  localparam int unsigned E_IL_DED = 7;
  localparam int unsigned E_RECORD = 8;
  localparam int unsigned E_AXI_ERR = 9;
  localparam int unsigned E_TIMEOUT = 10;
  localparam int unsigned E_ENC_FRAME = 11;
  localparam int unsigned E_ENC_LEN_ERR = 12;
  localparam int unsigned E_WDOG_STUCK = 13;
  localparam int unsigned E_CMP_GOOD = 14;
  localparam int unsigned E_CMP_FAILED = 15;
  localparam int unsigned E_CMP_OVF = 16;
  localparam int unsigned E_CMP_WDOG = 17;

  // counter index (offset 0x100 + 4 * index) and interrupt bit of every event, -1 for none
  localparam int EV_CNT_A[NUM_EV] = '{0, 1, 2, 3, 4, 5, 6, 7, 12, 15, 16, 13, 14, -1, 9, 10, 8, 11};
  localparam int EV_CNT_B[NUM_EV] = '{
      -1,
      -1,
      -1,
      -1,
      -1,
      -1,
      -1,
      -1,
      -1,
      -1,
      -1,
      -1,
      -1,
      -1,
      -1,
      -1,
      10,
      10
  };
  localparam int EV_IRQ[NUM_EV] = '{
      I_DROP,
      -1,
      I_LOCK,
      I_LOSS,
      I_ECC_SEC,
      I_ECC_DED,
      I_ECC_SEC,
      I_ECC_DED,
      I_RECORD,
      I_AXI_ERR,
      I_TIMEOUT,
      -1,
      I_ENC_LEN_ERR,
      I_WDOG_STUCK,
      -1,
      -1,
      -1,
      -1
  };

  logic clk;
  logic rst_n;
  int cycle;
  int access_cycle;
  int passed;
  int failed;

  // apb
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic irq;

  // unit side
  logic [NUM_EV-1:0] ev;
  sync_state_e sync_state;
  logic idle;
  logic halted;
  logic [15:0] ring_wr_idx;
  seq_t oldest_unreported;
  cw_result_t cmp;
  logic cmp_valid;
  logic desc_take;
  logic drained;
  int drain_cnt;

  // regs to jobmgr
  logic cfg_enable;
  logic cfg_loopback;
  logic job_push;
  job_cfg_t job_cfg;
  logic job_push_ready;
  logic job_flush;
  logic job_abort;
  job_t job_abort_id;
  logic soft_start;
  job_status_t job_status;
  logic ev_job_end;
  logic ev_soft_done;

  // outputs to the units
  mode_thr_t acq_thr;
  mode_thr_t lock_thr;
  logic [LOSS_W-1:0] loss_count;
  logic [31:0] wdog_cycles;
  logic ch_inj_arm;
  logic ch_inj_double;
  logic il_inj_arm;
  logic il_inj_double;
  logic [39:0] ring_base;
  logic [15:0] ring_entries;
  logic [15:0] ring_rd_idx;
  logic [31:0] bresp_timeout;
  logic enc_enable;
  mode_e enc_mode;
  rate_e enc_rate;
  count_t enc_pulse;
  logic desc_valid;
  desc_t desc;
  logic abort;
  job_t abort_job;
  logic soft_req;
  logic lost_valid;
  seq_t lost_upto;
  logic dp_rst_n;

  // aperture side
  logic ap_restart;
  ap_mask_t ap_enable;
  ap_delay_t [N_APERTURE_MAX-1:0] ap_delay;
  ap_mask_t ap_absent_now;
  ap_mask_t ev_ap_late;
  ap_mask_t ev_ap_absent;
  ap_mask_t ev_ap_absent_run;
  beat_num_t marker_beat;
  logic marker_valid;

  apz_regs #(
      .N_APERTURE(N_APERTURE)
  ) u_regs (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_apb_psel         (psel),
      .i_apb_penable      (penable),
      .i_apb_pwrite       (pwrite),
      .i_apb_paddr        (paddr),
      .i_apb_pwdata       (pwdata),
      .i_apb_pstrb        (pstrb),
      .i_apb_pprot        (pprot),
      .o_apb_pready       (pready),
      .o_apb_prdata       (prdata),
      .o_apb_pslverr      (pslverr),
      .o_irq              (irq),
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
      .o_cfg_acq_thr      (acq_thr),
      .o_cfg_lock_thr     (lock_thr),
      .o_cfg_loss_count   (loss_count),
      .i_sync_state       (sync_state),
      .i_ev_drop_cw       (ev[E_DROP_CW]),
      .i_ev_drop_beat     (ev[E_DROP_BEAT]),
      .i_ev_lock          (ev[E_LOCK]),
      .i_ev_loss          (ev[E_LOSS]),
      .o_wdog_cycles      (wdog_cycles),
      .i_wdog_stuck       (ev[E_WDOG_STUCK]),
      .i_idle             (idle),
      .i_cmp_valid        (cmp_valid),
      .i_cmp_ready        (1'b1),
      .i_cmp              (cmp),
      .o_ch_inj_arm       (ch_inj_arm),
      .o_ch_inj_double    (ch_inj_double),
      .o_il_inj_arm       (il_inj_arm),
      .o_il_inj_double    (il_inj_double),
      .i_ch_ecc_sec       (ev[E_CH_SEC]),
      .i_ch_ecc_ded       (ev[E_CH_DED]),
      .i_il_ecc_sec       (ev[E_IL_SEC]),
      .i_il_ecc_ded       (ev[E_IL_DED]),
      .o_cfg_ring_base    (ring_base),
      .o_cfg_ring_entries (ring_entries),
      .o_cfg_ring_rd_idx  (ring_rd_idx),
      .o_cfg_bresp_timeout(bresp_timeout),
      .i_ring_wr_idx      (ring_wr_idx),
      .i_oldest_unreported(oldest_unreported),
      .i_halted           (halted),
      .i_ev_record        (ev[E_RECORD]),
      .i_ev_axi_err       (ev[E_AXI_ERR]),
      .i_ev_timeout       (ev[E_TIMEOUT]),
      .o_enc_enable       (enc_enable),
      .o_enc_mode         (enc_mode),
      .o_enc_rate         (enc_rate),
      .o_enc_pulse        (enc_pulse),
      .i_ev_enc_frame     (ev[E_ENC_FRAME]),
      .i_ev_enc_len_err   (ev[E_ENC_LEN_ERR]),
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

  apz_jobmgr u_jobmgr (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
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

  // completion result of the cmp events
  always_comb begin
    cmp = '0;
    cmp_valid = ev[E_CMP_GOOD] || ev[E_CMP_FAILED] || ev[E_CMP_OVF] || ev[E_CMP_WDOG];
    cmp.good = ev[E_CMP_GOOD];
    cmp.crc_ok = ev[E_CMP_GOOD];
    cmp.ovf_count = ev[E_CMP_OVF] ? OVF_CNT_W'(5) : '0;
    cmp.watchdog = ev[E_CMP_WDOG];
  end

  // dma model: drained a few cycles after the request, held until the datapath reset
  always_ff @(posedge clk) begin
    if (!rst_n || !dp_rst_n || !soft_req) begin
      drain_cnt <= 0;
    end else if (drain_cnt < DRAIN_DELAY) begin
      drain_cnt <= drain_cnt + 1;
    end
  end
  assign drained = soft_req && (drain_cnt == DRAIN_DELAY);

  // soft reset monitor
  int   mon_lost_pulses;
  int   mon_dp_low;
  int   mon_dp_fall;
  int   mon_dp_rise;
  int   mon_lost_cycle;
  int   mon_drained_cycle;
  int   mon_req_rise;
  seq_t mon_lost_upto;
  int   mon_abort_pulses;
  job_t mon_abort_job;
  int   mon_job_end_pulses;
  logic dp_rst_n_q;
  logic soft_req_q;

  always @(posedge clk) begin
    dp_rst_n_q <= dp_rst_n;
    soft_req_q <= soft_req;
    if (rst_n) begin
      if (lost_valid) begin
        mon_lost_pulses <= mon_lost_pulses + 1;
        mon_lost_cycle  <= cycle;
        mon_lost_upto   <= lost_upto;
      end
      if (!dp_rst_n) mon_dp_low <= mon_dp_low + 1;
      if (!dp_rst_n && dp_rst_n_q) mon_dp_fall <= cycle;
      if (dp_rst_n && !dp_rst_n_q) mon_dp_rise <= cycle;
      if (drained && mon_drained_cycle < 0) mon_drained_cycle <= cycle;
      if (soft_req && !soft_req_q) mon_req_rise <= cycle;
      if (abort) begin
        mon_abort_pulses <= mon_abort_pulses + 1;
        mon_abort_job <= abort_job;
      end
      if (ev_job_end) mon_job_end_pulses <= mon_job_end_pulses + 1;
    end
  end

  task automatic mon_clear();
    mon_lost_pulses = 0;
    mon_dp_low = 0;
    mon_dp_fall = -1;
    mon_dp_rise = -1;
    mon_lost_cycle = -1;
    mon_drained_cycle = -1;
    mon_req_rise = -1;
    mon_abort_pulses = 0;
    mon_abort_job = '0;
    mon_job_end_pulses = 0;
  endtask

  // clock and watchdog
  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) begin
      $display("FAIL watchdog: %0d cycles", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "cycle watchdog");
    end
  end

  // checks
  function automatic void check(input logic cond, input string what);
    if (cond === 1'b1) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL [%0d] %s", cycle, what);
    end
  endfunction

  function automatic void check_eq(input logic [31:0] got, input logic [31:0] exp,
                                   input string what);
    if (got === exp) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL [%0d] %s: got 0x%08h expected 0x%08h", cycle, what, got, exp);
    end
  endfunction

  // the mapped word addresses of the register map
  function automatic logic doc_mapped(input logic [11:0] addr);
    logic [11:0] word;
    word = {addr[11:2], 2'b00};
    return (word <= 12'h014) || (word >= 12'h020 && word <= 12'h068) || (word == 12'h070) ||
        (word >= 12'h080 && word <= 12'h088) || (word >= 12'h090 && word <= 12'h09C) ||
        (word >= 12'h0A4 && word <= 12'h0AC) || (word >= 12'h100 && word <= 12'h140) ||
        (word >= 12'h150 && word <= 12'h16C);
  endfunction

  // every drive happens one time unit after a rising edge
  task automatic step(input int n = 1);
    repeat (n) @(posedge clk);
    #1;
  endtask

  task automatic apb(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? wdata : 32'($urandom);
    pstrb = write ? strb : 4'h0;
    pprot = 3'($urandom);
    @(posedge clk);
    #1;
    penable = 1'b1;
    access_cycle = cycle;
    #(PERIOD / 2);
    check(pready === 1'b1, "pready high in access");
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 12'($urandom);
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data, input logic exp_err = 1'b0);
    logic [31:0] rdata;
    logic err;
    apb(1'b1, addr, data, 4'hF, rdata, err);
    check(err === exp_err, $sformatf("pslverr %0b on write 0x%03h", exp_err, addr));
    check_eq(rdata, 32'h0, $sformatf("prdata zero on write 0x%03h", addr));
  endtask

  task automatic wr_strb(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb);
    logic [31:0] rdata;
    logic err;
    apb(1'b1, addr, data, strb, rdata, err);
    check(err === 1'b0, $sformatf("no pslverr on strobed write 0x%03h", addr));
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data, input logic exp_err = 1'b0);
    logic err;
    apb(1'b0, addr, 32'h0, 4'h0, data, err);
    check(err === exp_err, $sformatf("pslverr %0b on read 0x%03h", exp_err, addr));
  endtask

  task automatic rd_check(input logic [11:0] addr, input logic [31:0] exp, input string what);
    logic [31:0] data;
    rd(addr, data);
    check_eq(data, exp, what);
  endtask

  task automatic pulse(input int unsigned e);
    ev[e] = 1'b1;
    step();
    ev[e] = 1'b0;
  endtask

  // one codeword commit, only while the job manager offers a descriptor
  task automatic take(inout seq_t seq_model);
    int guard;
    guard = 0;
    while (!desc_valid && guard < 50) begin
      step();
      guard++;
    end
    check(desc_valid === 1'b1, "descriptor offered for a take");
    check_eq(32'(desc.seq), 32'(seq_model), "descriptor sequence number");
    desc_take = 1'b1;
    step();
    desc_take = 1'b0;
    seq_model++;
  endtask

  function automatic logic [31:0] job_cfg_word(input int mode, input int rate, input int early,
                                               input int limit, input int id);
    return (32'(id) << 24) | (32'(limit) << 8) | (32'(early) << 5) | (32'(rate) << 4) | 32'(mode);
  endfunction

  task automatic push_job(input int mode, input int rate, input int early, input int limit,
                          input int id, input int scale, input int erase, input int count,
                          input logic exp_err = 1'b0);
    wr(A_JOB_CFG, job_cfg_word(mode, rate, early, limit, id));
    wr(A_JOB_LLR, (32'(erase) << 16) | 32'(scale));
    wr(A_JOB_COUNT, 32'(count));
    wr(A_JOB_CMD, 32'h1, exp_err);
  endtask

  task automatic hard_reset(input int n = 3);
    rst_n = 1'b0;
    step(n);
    rst_n = 1'b1;
  endtask

  task automatic idle_inputs();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    ev = '0;
    sync_state = SYNC_SEARCH;
    idle = 1'b1;
    halted = 1'b0;
    ring_wr_idx = '0;
    oldest_unreported = '0;
    desc_take = 1'b0;
    ap_absent_now = '0;
    ev_ap_late = '0;
    ev_ap_absent = '0;
    ev_ap_absent_run = '0;
    marker_beat = '0;
    marker_valid = 1'b0;
  endtask

  // reset values of the whole map
  task automatic check_reset_values(input string tag);
    logic [31:0] data;
    rd_check(A_ID, 32'h4150_5A01, {tag, " ID"});
    rd_check(A_PARAMS,
             (32'(WIN_LEN) << 24) | (32'(N_OUTER) << 16) | (32'(N_APERTURE) << 12) |
                 (32'(SM_W) << 8) | (32'(LLR_W) << 4) | 32'(NZ_MAX),
             {tag, " PARAMS"});
    rd_check(A_STATUS, 32'h0, {tag, " STATUS"});
    rd_check(A_IRQ_STATUS, 32'h0, {tag, " IRQ_STATUS"});
    rd_check(A_JOB_CMD, 32'h0, {tag, " JOB_CMD reads 0"});
    rd_check(A_JOB_STATUS, 32'h0, {tag, " JOB_STATUS"});
    rd_check(A_JOB_ACCEPTED, 32'h0, {tag, " JOB_ACCEPTED"});
    rd_check(A_NEXT_SEQ, 32'h0, {tag, " NEXT_SEQ"});
    rd_check(A_OLDEST_SEQ, 32'h0, {tag, " OLDEST_SEQ"});
    rd_check(A_INJ_CMD, 32'h0, {tag, " INJ_CMD reads 0"});
    rd_check(A_RING_WR_IDX, 32'h0, {tag, " RING_WR_IDX"});
    for (int r = 0; r < NUM_RW; r++) begin
      rd_check(RW_ADDR[r], RW_RESET[r], $sformatf("%s reset 0x%03h", tag, RW_ADDR[r]));
    end
    for (int c = 0; c < NUM_CNT; c++) begin
      rd_check(A_CNT_FIRST + 12'(4 * c), 32'h0, $sformatf(
               "%s counter 0x%03h", tag, 12'h100 + 12'(4 * c)));
    end
    check(irq === 1'b0, {tag, " irq low"});
    check(desc_valid === 1'b0, {tag, " no descriptor"});
    check(soft_req === 1'b0, {tag, " no soft request"});
    check(dp_rst_n === 1'b1, {tag, " datapath out of reset"});
    check(ring_base === 40'h0 && ring_entries === 16'd16 && ring_rd_idx === 16'h0, {
          tag, " ring settings"});
    check(
        acq_thr[MODE_M16] === 6'd16 && acq_thr[MODE_M32] === 6'd14 &&
          acq_thr[MODE_M64] === 6'd12 && acq_thr[MODE_M128] === 6'd11,
        {tag, " acquisition thresholds"});
    check(
        lock_thr[MODE_M16] === 6'd13 && lock_thr[MODE_M32] === 6'd10 &&
          lock_thr[MODE_M64] === 6'd9 && lock_thr[MODE_M128] === 6'd8,
        {tag, " lock thresholds"});
    check(loss_count === 4'd3, {tag, " loss count"});
    check(wdog_cycles === 32'h0004_0000 && bresp_timeout === 32'h0010_0000, {tag, " limits"});
    check(
        enc_enable === 1'b0 && enc_mode === MODE_M16 && enc_rate === RATE_1_2 && enc_pulse === 4'd1,
        {tag, " encoder settings"});
    check(!cfg_enable && !cfg_loopback, {tag, " control outputs"});
    check_ap_reset_values(tag);
    data = '0;
  endtask

  // tests

  task automatic test_rw();
    logic [31:0] shadow[NUM_RW];
    logic [31:0] data;
    logic [31:0] value;
    logic [3:0] strb;
    int r;
    for (int i = 0; i < NUM_RW; i++) shadow[i] = RW_RESET[i];
    for (int n = 0; n < 600; n++) begin
      r = $urandom_range(NUM_RW - 1);
      value = $urandom;
      if (RW_ADDR[r] == A_CTRL) value[2] = 1'b0;
      strb = (n < 100) ? 4'hF : 4'($urandom);
      if ($urandom_range(3) == 0) begin
        rd(RW_ADDR[r] | 12'($urandom_range(3)), data);
        check_eq(data, shadow[r], $sformatf("read back 0x%03h", RW_ADDR[r]));
      end else begin
        wr_strb(RW_ADDR[r] | 12'($urandom_range(3)), value, strb);
        for (int b = 0; b < 4; b++) begin
          if (strb[b]) begin
            shadow[r][8*b+:8] = value[8*b+:8] & RW_MASK[r][8*b+:8];
          end
        end
      end
    end
    for (int i = 0; i < NUM_RW; i++) begin
      rd(RW_ADDR[i], data);
      check_eq(data, shadow[i], $sformatf("final read back 0x%03h", RW_ADDR[i]));
    end

    // outputs follow the fields
    check(ring_base === {shadow[8][7:0], shadow[7][31:11], 11'h0}, "ring base output");
    check(ring_entries === shadow[9][15:0] && ring_rd_idx === shadow[10][15:0],
          "ring index outputs");
    check(wdog_cycles === shadow[5] && bresp_timeout === shadow[6], "limit outputs");
    check(loss_count === shadow[4][19:16], "loss count output");
    for (int m = 0; m < 4; m++) begin
      check(acq_thr[m] === shadow[13][8*m+:6] && lock_thr[m] === shadow[14][8*m+:6], $sformatf(
            "threshold outputs of mode %0d", m));
    end
    check(
        enc_enable === shadow[11][0] && enc_mode === mode_e'(shadow[11][5:4]) &&
          enc_rate === rate_e'(shadow[11][8]) && enc_pulse === shadow[11][15:12],
        "encoder outputs");
    check(cfg_enable === shadow[12][0] && cfg_loopback === shadow[12][1], "control outputs");
    wr(A_CTRL, 32'h0);
    wr(A_IRQ_ENABLE, 32'h0);
  endtask

  task automatic test_errors();
    logic [31:0] data;
    logic [11:0] addr;
    logic mapped;
    int unmapped_seen;
    logic [11:0] fixed_unmapped[19] = '{
        12'h018,
        12'h01C,
        12'h06C,
        12'h074,
        12'h078,
        12'h0FC,
        12'h144,
        12'h148,
        12'h07C,
        12'h08C,
        12'h0A0,
        12'h0B0,
        12'h14C,
        12'h170,
        12'h17C,
        12'h180,
        12'h200,
        12'h800,
        12'hFFC
    };

    foreach (fixed_unmapped[i]) begin
      rd(fixed_unmapped[i], data, 1'b1);
      check_eq(data, 32'h0, "unmapped read returns 0");
      wr(fixed_unmapped[i], 32'hFFFF_FFFF, 1'b1);
    end

    // random addresses against the map
    unmapped_seen = 0;
    for (int n = 0; n < 300; n++) begin
      addr   = 12'($urandom);
      mapped = doc_mapped(addr);
      rd(addr, data, !mapped);
      if (!mapped) begin
        unmapped_seen++;
        check_eq(data, 32'h0, "random unmapped read returns 0");
      end
    end
    check(unmapped_seen > 200, "random addresses mostly unmapped");

    // read-only registers refuse writes
    for (int i = 0; i < NUM_RO; i++) begin
      logic [31:0] prior;
      rd(RO_ADDR[i], prior);
      wr(RO_ADDR[i], ~prior, 1'b1);
      rd_check(RO_ADDR[i], prior, $sformatf("read-only 0x%03h unchanged", RO_ADDR[i]));
    end

    // write-only registers read 0 without error
    wr(A_INJ_CMD, 32'h10);
    rd_check(A_INJ_CMD, 32'h0, "INJ_CMD reads 0");
    rd_check(A_JOB_CMD, 32'h0, "JOB_CMD reads 0");
  endtask

  task automatic test_status_inputs();
    sync_state = SYNC_FLYWHEEL;
    idle = 1'b0;
    halted = 1'b1;
    ring_wr_idx = 16'hBEEF;
    oldest_unreported = 16'h1234;
    step();
    rd_check(A_STATUS, 32'h0000_0033, "STATUS sync, busy, halted");
    rd_check(A_RING_WR_IDX, 32'h0000_BEEF, "RING_WR_IDX");
    rd_check(A_OLDEST_SEQ, 32'h0000_1234, "OLDEST_SEQ");
    sync_state = SYNC_VERIFY;
    idle = 1'b1;
    halted = 1'b0;
    ring_wr_idx = '0;
    oldest_unreported = '0;
    step();
    rd_check(A_STATUS, 32'h0000_0001, "STATUS verify");
    sync_state = SYNC_SEARCH;
  endtask

  task automatic test_injection();
    int   ch_pulses;
    int   il_pulses;
    logic saw_double;
    logic saw_single;
    ch_pulses  = 0;
    il_pulses  = 0;
    saw_double = 1'b0;
    saw_single = 1'b0;
    fork
      begin
        wr(A_INJ_CMD, 32'h0000_0011);
        wr(A_INJ_CMD, 32'h0000_0002);
        wr(A_INJ_CMD, 32'h0000_0003);
        wr_strb(A_INJ_CMD, 32'h0000_0003, 4'h2);
        step(2);
      end
      begin
        repeat (14) begin
          @(posedge clk);
          if (ch_inj_arm) begin
            ch_pulses++;
            if (ch_inj_double) saw_double = 1'b1;
          end
          if (il_inj_arm) begin
            il_pulses++;
            if (!il_inj_double) saw_single = 1'b1;
          end
        end
      end
    join
    check(ch_pulses == 2, "channel-store arm pulses");
    check(il_pulses == 2, "extrinsic-memory arm pulses");
    check(saw_double && saw_single, "double flag follows the write");
  endtask

  task automatic test_irq();
    logic [31:0] data;
    logic [31:0] exp_status;

    exp_status = '0;
    wr(A_IRQ_ENABLE, 32'h0);
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);

    // every source sets its bit with the enables off
    for (int e = 0; e < NUM_EV; e++) begin
      pulse(e);
      if (EV_IRQ[e] >= 0) exp_status[EV_IRQ[e]] = 1'b1;
    end
    rd_check(A_IRQ_STATUS, exp_status, "IRQ_STATUS after every source");
    check(irq === 1'b0, "irq low with enables off");

    // enable one bit: irq one cycle after the enable takes effect
    wr(A_IRQ_ENABLE, 32'(1) << I_LOCK);
    check(irq === 1'b0, "irq not yet high in the cycle after the enable write");
    step();
    check(irq === 1'b1, "irq high one cycle later");

    // w1c of other bits keeps it high
    wr(A_IRQ_STATUS, ~(32'(1) << I_LOCK));
    exp_status = 32'(1) << I_LOCK;
    rd_check(A_IRQ_STATUS, exp_status, "w1c clears only written bits");
    check(irq === 1'b1, "irq still high");

    // clear the enabled bit
    wr(A_IRQ_STATUS, 32'(1) << I_LOCK);
    step();
    check(irq === 1'b0, "irq low after clear");
    rd_check(A_IRQ_STATUS, 32'h0, "IRQ_STATUS empty");

    // strobe without the byte does not clear
    pulse(E_AXI_ERR);
    wr_strb(A_IRQ_STATUS, 32'hFFFF_FFFF, 4'h1);
    rd_check(A_IRQ_STATUS, 32'(1) << I_AXI_ERR, "w1c honours pstrb");
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);

    // event in the access cycle of the clear wins
    pulse(E_LOSS);
    fork
      wr(A_IRQ_STATUS, 32'(1) << I_LOSS);
      begin
        step();
        ev[E_LOSS] = 1'b1;
        step();
        ev[E_LOSS] = 1'b0;
      end
    join
    rd_check(A_IRQ_STATUS, 32'(1) << I_LOSS, "event beats w1c in the same cycle");

    // event in the cycle after the clear sets again, one in the setup cycle is cleared
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);
    fork
      wr(A_IRQ_STATUS, 32'(1) << I_DROP);
      begin
        ev[E_DROP_CW] = 1'b1;
        step();
        ev[E_DROP_CW] = 1'b0;
      end
    join
    rd_check(A_IRQ_STATUS, 32'h0, "event before the clear is cleared");

    // two sources of one bit in one cycle
    ev[E_CH_DED] = 1'b1;
    ev[E_IL_DED] = 1'b1;
    step();
    ev = '0;
    rd_check(A_IRQ_STATUS, 32'(1) << I_ECC_DED, "two sources set one bit");

    // enable written in the cycle of an event
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);
    fork
      wr(A_IRQ_ENABLE, 32'(1) << I_RECORD);
      begin
        step();
        ev[E_RECORD] = 1'b1;
        step();
        ev[E_RECORD] = 1'b0;
      end
    join
    check(irq === 1'b0, "irq low in the cycle after enable and event");
    step();
    check(irq === 1'b1, "irq high when enable and event meet");
    wr(A_IRQ_ENABLE, 32'h0);
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);
    step();
    check(irq === 1'b0, "irq low at the end");
  endtask

  task automatic read_counters(ref logic [31:0] exp[NUM_CNT], input string tag);
    for (int c = 0; c < NUM_CNT; c++) begin
      rd_check(A_CNT_FIRST + 12'(4 * c), exp[c], $sformatf(
               "%s counter 0x%03h", tag, 12'h100 + 12'(4 * c)));
    end
  endtask

  task automatic test_counters();
    logic [31:0] exp  [NUM_CNT];
    logic [31:0] data;
    for (int c = 0; c < NUM_CNT; c++) begin
      wr(A_CNT_FIRST + 12'(4 * c), 32'h0);
      exp[c] = 0;
    end

    // random event bursts against the model
    for (int n = 0; n < 400; n++) begin
      ev = '0;
      for (int k = 0; k < 3; k++) begin
        int e;
        e = $urandom_range(NUM_EV - 1);
        if (e >= E_CMP_GOOD) begin
          if (ev[E_CMP_GOOD+:4] != '0) continue;
        end
        ev[e] = 1'b1;
      end
      for (int e = 0; e < NUM_EV; e++) begin
        if (ev[e]) begin
          if (EV_CNT_A[e] >= 0) exp[EV_CNT_A[e]]++;
          if (EV_CNT_B[e] >= 0) exp[EV_CNT_B[e]]++;
        end
      end
      step();
      ev = '0;
      if ($urandom_range(7) == 0) step($urandom_range(3));
    end
    read_counters(exp, "after events");

    // a clear alone, any strobe
    wr_strb(A_CNT_FIRST + 12'h008, 32'h0, 4'h0);
    exp[2] = 0;
    rd_check(A_CNT_FIRST + 12'h008, 32'h0, "counter cleared by a write with no strobe");

    // clear and event in one cycle leave 1
    for (int c = 0; c < NUM_CNT; c++) begin
      int e;
      e = -1;
      for (int k = 0; k < NUM_EV; k++) begin
        if (EV_CNT_A[k] == c && e < 0) e = k;
      end
      fork
        wr(A_CNT_FIRST + 12'(4 * c), 32'hFFFF_FFFF);
        begin
          step();
          ev[e] = 1'b1;
          step();
          ev[e] = 1'b0;
        end
      join
      exp[c] = 1;
      if (EV_CNT_B[e] >= 0 && EV_CNT_B[e] != c) exp[EV_CNT_B[e]]++;
    end
    read_counters(exp, "clear meets event");

    // saturation, counters preset near the top through a force
    for (int c = 0; c < NUM_CNT; c++) begin
      wr(A_CNT_FIRST + 12'(4 * c), 32'h0);
    end
    force u_regs.g_counter[3].u_counter.count_r = 32'hFFFF_FFFD;
    force u_regs.g_counter[12].u_counter.count_r = 32'hFFFF_FFFD;
    step();
    release u_regs.g_counter[3].u_counter.count_r;
    release u_regs.g_counter[12].u_counter.count_r;
    repeat (5) begin
      ev[E_LOSS]   = 1'b1;
      ev[E_RECORD] = 1'b1;
      step();
      ev = '0;
    end
    rd_check(A_CNT_FIRST + 12'h00C, 32'hFFFF_FFFF, "CNT_LOCK_LOSS saturates");
    rd_check(A_CNT_FIRST + 12'h030, 32'hFFFF_FFFF, "CNT_RECORDS saturates");
    pulse(E_LOSS);
    rd_check(A_CNT_FIRST + 12'h00C, 32'hFFFF_FFFF, "saturated counter holds");
    wr(A_CNT_FIRST + 12'h00C, 32'h0);
    rd_check(A_CNT_FIRST + 12'h00C, 32'h0, "saturated counter clears");
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);
  endtask

  task automatic check_job_status(input int count, input int head, input string what);
    logic [31:0] data;
    rd(A_JOB_STATUS, data);
    check_eq(data & 32'h0000_FF03, (32'(head) << 8) | 32'(count), what);
  endtask

  task automatic check_last(input int id, input int how, input string what);
    logic [31:0] data;
    rd(A_JOB_STATUS, data);
    check_eq(data & 32'h07FF_0000, 32'h0400_0000 | (32'(how) << 24) | (32'(id) << 16), what);
  endtask

  task automatic test_jobs(inout seq_t seq_model);
    logic [31:0] data;
    int low_cycles;

    wr(A_CTRL, 32'h1);
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);
    mon_clear();

    // push into an empty queue: offered from the next cycle
    push_job(1, 1, 0, 5, 8'h11, 8'h33, 12'h123, 3);
    check(desc_valid === 1'b1, "descriptor offered in the cycle after the push");
    check(
        desc.job == 8'h11 && desc.mode == MODE_M32 && desc.rate == RATE_2_3 &&
          desc.iter_limit == 5'd5 && desc.early_stop == 1'b0 && desc.scale[0] == 8'h33 &&
          desc.erase[0] == 12'h123 && desc.absent == '0,
        "descriptor fields");
    check_eq(32'(desc.seq), 32'(seq_model), "descriptor sequence number");
    check_job_status(1, 8'h11, "one job held");

    // second job, third refused
    push_job(2, 0, 1, 16, 8'h22, 8'h44, 12'h456, 0);
    check_job_status(2, 8'h11, "two jobs held");
    push_job(3, 0, 1, 8, 8'h33, 8'h44, 12'h456, 0, 1'b1);
    check_job_status(2, 8'h11, "refused push changes nothing");
    rd_check(A_IRQ_STATUS, 32'(1) << I_JOB_REJECT, "JOB_REJECT on a full queue");
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);

    // the head job ends after its count
    take(seq_model);
    take(seq_model);
    rd_check(A_JOB_ACCEPTED, 32'd2, "JOB_ACCEPTED counts the head job");
    rd_check(A_NEXT_SEQ, 32'(seq_model), "NEXT_SEQ follows the takes");
    take(seq_model);
    check(desc_valid === 1'b0, "no descriptor in the cycle after the last take");
    low_cycles = 1;
    while (!desc_valid && low_cycles < 10) begin
      step();
      if (!desc_valid) low_cycles++;
    end
    check(low_cycles >= 1 && desc_valid, "acceptance gap between jobs, then the next job");
    check(desc.job == 8'h22 && desc.mode == MODE_M64 && desc.iter_limit == 5'd16 && desc.early_stop,
          "second job descriptor");
    check_job_status(1, 8'h22, "second job at the head");
    check_last(8'h11, 0, "first job ended by count");
    rd_check(A_JOB_ACCEPTED, 32'd0, "JOB_ACCEPTED restarts");
    rd_check(A_IRQ_STATUS, 32'(1) << I_JOB_END, "JOB_END on a count end");
    check(mon_job_end_pulses == 1, "one job end");
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);

    // unbounded job runs until a flush
    repeat (5) take(seq_model);
    rd_check(A_JOB_ACCEPTED, 32'd5, "unbounded job accepts");
    check_job_status(1, 8'h22, "unbounded job still held");
    wr(A_CTRL, 32'h0);
    check(desc_valid === 1'b0, "enable clear pauses acceptance");
    check_job_status(1, 8'h22, "paused job kept");
    wr(A_CTRL, 32'h1);
    check(desc_valid === 1'b1, "acceptance resumes");
    wr(A_JOB_CMD, 32'h2);
    check(desc_valid === 1'b0, "flush stops acceptance");
    check_job_status(0, 0, "queue empty after flush");
    check_last(8'h22, 1, "flush end");
    rd_check(A_STATUS, 32'h0, "JOB_ACTIVE clear");
    wr(A_JOB_CMD, 32'h2);
    check_last(8'h22, 1, "flush on an empty queue does nothing");
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);

    // abort by id
    mon_clear();
    push_job(0, 0, 1, 8, 8'h44, 8'h10, 12'h28, 0);
    rd_check(A_STATUS, 32'h80, "JOB_ACTIVE set");
    take(seq_model);
    wr(A_JOB_CMD, 32'h0000_9904);
    step();
    check(mon_abort_pulses == 1 && mon_abort_job == 8'h99, "abort pulse with a foreign id");
    check_job_status(1, 8'h44, "foreign abort keeps the head job");
    check(desc_valid === 1'b1, "foreign abort keeps acceptance");
    wr(A_JOB_CMD, 32'h0000_4404);
    step();
    check(mon_abort_pulses == 2 && mon_abort_job == 8'h44, "abort pulse with the head id");
    check_job_status(0, 0, "head abort ends the job");
    check_last(8'h44, 2, "abort end");

    // abort and flush together
    push_job(0, 0, 1, 8, 8'h55, 8'h10, 12'h28, 0);
    push_job(0, 0, 1, 8, 8'h66, 8'h10, 12'h28, 0);
    wr(A_JOB_CMD, 32'h0000_7706);
    step();
    check_last(8'h55, 1, "abort of another id with a flush ends the head as a flush");
    check(mon_abort_job == 8'h77, "abort id passed");
    check_job_status(1, 8'h66, "waiting job promoted");
    wr(A_JOB_CMD, 32'h0000_6606);
    check_last(8'h66, 2, "abort of the head id with a flush ends it as an abort");
    check_job_status(0, 0, "queue empty");

    // abort id byte without its strobe counts as 0
    push_job(0, 0, 1, 8, 8'h00, 8'h10, 12'h28, 0);
    wr_strb(A_JOB_CMD, 32'h0000_7704, 4'h1);
    step();
    check(mon_abort_job == 8'h00, "unstrobed abort id reads 0");
    check_last(8'h00, 2, "abort of job 0");

    // count end in the cycle of a flush: ends by count, the waiting job stays
    push_job(0, 0, 1, 8, 8'h77, 8'h10, 12'h28, 1);
    push_job(0, 0, 1, 8, 8'h78, 8'h10, 12'h28, 0);
    check(desc_valid === 1'b1, "job offered");
    fork
      wr(A_JOB_CMD, 32'h2);
      begin
        step();
        check(desc_valid === 1'b1, "descriptor offered in the access cycle");
        desc_take = 1'b1;
        step();
        desc_take = 1'b0;
        seq_model++;
      end
    join
    check_last(8'h77, 0, "count wins over a flush in the same cycle");
    check_job_status(1, 8'h78, "waiting job not flushed");

    // push in the cycle the head job ends is refused
    wr(A_JOB_CMD, 32'h2);
    push_job(0, 0, 1, 8, 8'h79, 8'h10, 12'h28, 1);
    push_job(0, 0, 1, 8, 8'h7A, 8'h10, 12'h28, 0);
    wr(A_JOB_CFG, job_cfg_word(0, 0, 1, 8, 8'h7B));
    wr(A_JOB_COUNT, 32'h0);
    while (!desc_valid) step();
    fork
      wr(A_JOB_CMD, 32'h1, 1'b1);
      begin
        step();
        desc_take = 1'b1;
        step();
        desc_take = 1'b0;
        seq_model++;
      end
    join
    check_last(8'h79, 0, "head ended by count");
    check_job_status(1, 8'h7A, "push refused in the cycle the head ended");
    wr(A_JOB_CMD, 32'h2);

    // iteration limits
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);
    push_job(0, 0, 1, 0, 8'h80, 8'h10, 12'h28, 0, 1'b1);
    push_job(0, 0, 1, 17, 8'h81, 8'h10, 12'h28, 0, 1'b1);
    push_job(0, 0, 1, 31, 8'h82, 8'h10, 12'h28, 0, 1'b1);
    check_job_status(0, 0, "illegal limits refused");
    rd_check(A_IRQ_STATUS, 32'(1) << I_JOB_REJECT, "JOB_REJECT on an illegal limit");
    push_job(0, 0, 1, 1, 8'h83, 8'h10, 12'h28, 0);
    push_job(0, 0, 1, 16, 8'h84, 8'h10, 12'h28, 0);
    check_job_status(2, 8'h83, "limits 1 and 16 accepted");
    check(desc.iter_limit == 5'd1, "limit 1 in the descriptor");
    wr(A_JOB_CMD, 32'h2);
    check(desc.iter_limit == 5'd16 || !desc_valid, "next job");
    wr(A_JOB_CMD, 32'h2);
    check_job_status(0, 0, "queue empty at the end");
    rd_check(A_NEXT_SEQ, 32'(seq_model), "NEXT_SEQ at the end of the job tests");
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);
  endtask

  task automatic test_soft_reset(inout seq_t seq_model);
    logic [31:0] data;
    logic err;
    seq_t seq_before;
    int w_cycle;

    wr(A_CTRL, 32'h1);
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);
    wr(A_WDOG, 32'h1234_5678);
    pulse(E_DROP_CW);
    push_job(0, 0, 1, 8, 8'h90, 8'h10, 12'h28, 0);
    push_job(1, 0, 1, 8, 8'h91, 8'h10, 12'h28, 0);
    take(seq_model);
    take(seq_model);
    oldest_unreported = seq_model - 2;
    seq_before = seq_model;
    mon_clear();

    // a take in the cycle of the write is still accepted
    fork
      wr(A_CTRL, 32'h5);
      begin
        step();
        w_cycle = cycle;
        check(desc_valid === 1'b1, "descriptor in the write cycle");
        desc_take = 1'b1;
        step();
        desc_take = 1'b0;
        check(desc_valid === 1'b0, "acceptance stops in the cycle after the write");
        seq_model++;
      end
    join
    rd(A_CTRL, data);
    check_eq(data, 32'h5, "CTRL.SOFT_RESET reads 1 in progress");
    rd(A_STATUS, data);
    check(data[6] === 1'b1, "STATUS.SOFT_BUSY");
    wr(A_CTRL, 32'h5);
    check(dp_rst_n === 1'b1 || mon_drained_cycle >= 0, "no reset before drained");

    // wait for the end
    while (mon_lost_pulses == 0 && cycle < w_cycle + 100) begin
      check(!(dp_rst_n === 1'b0 && mon_drained_cycle < 0), "datapath reset only after drained");
      check(desc_valid === 1'b0, "no acceptance during the soft reset");
      step();
    end
    check(mon_req_rise > w_cycle, "request after the write");
    check(mon_drained_cycle >= mon_req_rise, "drained after the request");
    check(mon_dp_fall > mon_drained_cycle, "hold after drained");
    check(mon_dp_low == 4, $sformatf("datapath reset held 4 cycles (%0d)", mon_dp_low));
    check(mon_lost_cycle == mon_dp_rise, "lost pulse in the first cycle after the release");
    check(mon_lost_pulses == 1, "one lost pulse");
    check_eq(32'(mon_lost_upto), 32'(seq_before + 1),
             "LOST_UPTO includes the take of the write cycle");
    check(soft_req === 1'b0, "request low after the release");

    // first cycle after the lost pulse
    check(desc_valid === 1'b1, "acceptance resumes after the soft reset");
    check(desc.job == 8'h91, "waiting job promoted");
    rd_check(A_CTRL, 32'h1, "CTRL.SOFT_RESET reads 0 after completion");
    rd_check(A_IRQ_STATUS, 32'((1 << I_SOFT_DONE) | (1 << I_JOB_END) | (1 << I_DROP)),
             "SOFT_DONE and JOB_END");
    check_last(8'h90, 3, "head ended by soft reset");
    check_job_status(1, 8'h91, "waiting job kept");
    rd_check(A_NEXT_SEQ, 32'(seq_model), "NEXT_SEQ kept");
    rd_check(A_WDOG, 32'h1234_5678, "settings kept");
    rd_check(A_CNT_FIRST, 32'd1, "counters kept");
    check(lost_upto == seq_before + 1, "LOST_UPTO held");
    wr(A_CNT_FIRST, 32'h0);
    wr(A_WDOG, 32'h0004_0000);
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);

    // soft reset with an empty queue and an apb access in the first cycle after it
    wr(A_JOB_CMD, 32'h2);
    mon_clear();
    seq_before = seq_model;
    wr(A_CTRL, 32'h5);
    while (dp_rst_n === 1'b1) step();
    while (dp_rst_n === 1'b0) step();
    check(lost_valid === 1'b1, "lost pulse in the first cycle after the release");
    apb(1'b1, A_JOB_COUNT, 32'hCAFE_0001, 4'hF, data, err);
    check(err === 1'b0, "write in the first cycle after the soft reset");
    rd_check(A_JOB_COUNT, 32'hCAFE_0001, "first-cycle write took effect");
    check_eq(32'(mon_lost_upto), 32'(seq_before), "LOST_UPTO with no take");
    check_last(8'h91, 1, "a soft reset with an empty queue ends no job");
    check_job_status(0, 0, "queue empty");
    wr(A_JOB_COUNT, 32'h0);
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);

    // read in the first cycle after release sees the setup-cycle value
    mon_clear();
    wr(A_CTRL, 32'h5);
    while (dp_rst_n === 1'b1) step();
    while (dp_rst_n === 1'b0) step();
    apb(1'b0, A_CTRL, 32'h0, 4'h0, data, err);
    check(err === 1'b0 && data == 32'h5, "read in the first cycle after the soft reset");
    rd_check(A_CTRL, 32'h1, "soft reset complete");
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);
    wr(A_CTRL, 32'h0);
  endtask

  task automatic test_hard_reset_mid(inout seq_t seq_model);
    logic [31:0] data;
    logic err;
    wr(A_CTRL, 32'h1);
    push_job(0, 0, 1, 8, 8'hA0, 8'h10, 12'h28, 0);
    push_job(0, 0, 1, 8, 8'hA1, 8'h10, 12'h28, 0);
    take(seq_model);
    pulse(E_RECORD);
    wr(A_IRQ_ENABLE, 32'hFFFF_FFFF);
    wr(A_RING_BASE_LO, 32'hFFFF_FFFF);

    // hard reset in the middle of a soft reset
    wr(A_CTRL, 32'h5);
    mon_clear();
    step(3);
    check(soft_req === 1'b1, "soft reset draining");
    rst_n = 1'b0;
    step();
    check(dp_rst_n === 1'b0, "datapath in reset during the hard reset");
    oldest_unreported = '0;
    step(2);
    rst_n = 1'b1;

    // access in the first cycle after the hard reset
    apb(1'b0, A_ID, 32'h0, 4'h0, data, err);
    check(err === 1'b0, "no error in the first cycle after the hard reset");
    check_eq(data, 32'h4150_5A01, "ID in the first cycle after the hard reset");
    check(dp_rst_n === 1'b1, "datapath out of reset with the registers");
    seq_model = '0;
    check_reset_values("after mid-traffic hard reset");
    check(mon_lost_pulses == 0, "no lost pulse from an interrupted soft reset");
  endtask

  task automatic test_seq_wrap(inout seq_t seq_model);
    wr(A_CTRL, 32'h1);
    push_job(0, 0, 1, 8, 8'hB0, 8'h10, 12'h28, 0);
    force u_jobmgr.seq_r = 16'hFFFE;
    step();
    release u_jobmgr.seq_r;
    seq_model = 16'hFFFE;
    repeat (4) take(seq_model);
    rd_check(A_NEXT_SEQ, 32'h0000_0002, "sequence number wraps");
    wr(A_JOB_CMD, 32'h2);
    wr(A_CTRL, 32'h0);
    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);
  endtask

  `include "tb_regs_queue.svh"
  `include "tb_regs_ap.svh"

  initial begin
    seq_t seq_model;
    logic [31:0] data;
    logic err;
    passed = 0;
    failed = 0;
    cycle = 0;
    seq_model = '0;
    void'($urandom(32'd20251));
    idle_inputs();
    mon_clear();
    rst_n = 1'b0;
    step(4);
    rst_n = 1'b1;

    // first cycle after the hard reset
    apb(1'b0, A_ID, 32'h0, 4'h0, data, err);
    check(err === 1'b0 && data == 32'h4150_5A01, "ID read in the first cycle after reset");
    check_reset_values("reset");

    // the job queue ends alone
    if ($test$plusargs("queue")) begin
      test_queue_ends(seq_model);
      $display("%0d passed, %0d failed", passed, failed);
      if (failed != 0 || passed == 0) $fatal(1, "tb_regs queue test failed");
      $finish;
      wait (1'b0);
    end

    test_rw();
    test_errors();
    test_status_inputs();
    test_injection();
    test_irq();
    test_counters();
    test_ap_registers();
    test_ap_restart();
    test_ap_status();
    test_ap_counters();
    test_ap_irq();
    test_ap_jobs(seq_model);
    test_jobs(seq_model);
    test_soft_reset(seq_model);
    test_seq_wrap(seq_model);
    test_hard_reset_mid(seq_model);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_regs failed");
    $finish;
  end

endmodule
