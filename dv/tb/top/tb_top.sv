module tb_top #(
    parameter int unsigned N_APERTURE = 4
);
  import apz_pkg::*;
  import apz_tb_pkg::*;
  import apz_model_pkg::*;

  // register map
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_PARAMS = 12'h004;
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_STATUS = 12'h00C;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] REG_JOB_CFG = 12'h020;
  localparam logic [11:0] REG_JOB_LLR = 12'h024;
  localparam logic [11:0] REG_JOB_COUNT = 12'h028;
  localparam logic [11:0] REG_JOB_CMD = 12'h02C;
  localparam logic [11:0] REG_JOB_STATUS = 12'h030;
  localparam logic [11:0] REG_NEXT_SEQ = 12'h038;
  localparam logic [11:0] REG_OLDEST_SEQ = 12'h03C;
  localparam logic [11:0] REG_SYNC_CFG = 12'h040;
  localparam logic [11:0] REG_INJ_CMD = 12'h04C;
  localparam logic [11:0] REG_RING_BASE_LO = 12'h050;
  localparam logic [11:0] REG_RING_BASE_HI = 12'h054;
  localparam logic [11:0] REG_RING_ENTRIES = 12'h058;
  localparam logic [11:0] REG_RING_RD_IDX = 12'h05C;
  localparam logic [11:0] REG_RING_WR_IDX = 12'h060;
  localparam logic [11:0] REG_SYNC_ACQ = 12'h064;
  localparam logic [11:0] REG_SYNC_LOCK = 12'h068;
  localparam logic [11:0] REG_ENC_CTRL = 12'h070;
  localparam logic [11:0] REG_UNMAPPED = 12'h0FC;
  localparam logic [11:0] REG_CNT_DROP_CW = 12'h100;
  localparam logic [11:0] REG_CNT_DROP_BEAT = 12'h104;
  localparam logic [11:0] REG_CNT_LOCK = 12'h108;
  localparam logic [11:0] REG_CNT_LOCK_LOSS = 12'h10C;
  localparam logic [11:0] REG_CNT_EXT_DED = 12'h11C;
  localparam logic [11:0] REG_CNT_OVF_CW = 12'h120;
  localparam logic [11:0] REG_CNT_GOOD = 12'h124;
  localparam logic [11:0] REG_CNT_FAILED = 12'h128;
  localparam logic [11:0] REG_CNT_RECORDS = 12'h130;
  localparam logic [11:0] REG_CNT_ENC_FRAMES = 12'h134;
  localparam logic [11:0] REG_CNT_ENC_LEN_ERR = 12'h138;
  localparam logic [31:0] ID_VALUE = 32'h4150_5A01;
  localparam logic [31:0] JOB_LLR_RESET = 32'h0028_0010;
  localparam logic [31:0] SYNC_CFG_RESET = 32'h0003_0000;
  localparam logic [31:0] SYNC_ACQ_RESET = 32'h0B0C_0E10;
  localparam logic [31:0] SYNC_LOCK_RESET = 32'h0809_0A0D;
  localparam logic [31:0] PARAMS_VALUE = {
    2'b0, 6'(WIN_LEN), 3'b0, 5'(N_OUTER), 4'(N_APERTURE), 4'(SM_W), 4'(LLR_W), 4'(NZ_MAX)
  };

  // register fields
  localparam logic [31:0] CTRL_ENABLE = 32'h1;
  localparam logic [31:0] CTRL_LOOPBACK = 32'h2;
  localparam logic [31:0] CTRL_SOFT_RESET = 32'h4;
  localparam logic [31:0] CMD_PUSH = 32'h1;
  localparam logic [31:0] INJ_EXTR = 32'h2;
  localparam logic [31:0] INJ_DOUBLE = 32'h10;
  localparam int unsigned IRQ_RECORD = 0;
  localparam int unsigned IRQ_JOB_END = 1;
  localparam int unsigned IRQ_JOB_REJECT = 2;
  localparam int unsigned IRQ_LOCK = 3;
  localparam int unsigned IRQ_LOSS = 4;
  localparam int unsigned IRQ_DROP = 5;
  localparam int unsigned IRQ_ECC_DED = 7;
  localparam int unsigned IRQ_SOFT_DONE = 11;
  localparam int unsigned SYNC_SEARCH = 0;
  localparam int unsigned SYNC_LOCK = 2;
  localparam int unsigned END_BY_ABORT = 2;
  localparam int unsigned AXI_MAX_BURSTS = 8;
  localparam int unsigned END_SOFT_RESET = 3;

  // record flags
  localparam int unsigned F_GOOD = 0;
  localparam int unsigned F_CRC_OK = 1;
  localparam int unsigned F_OVERFLOW = 2;
  localparam int unsigned F_ECC_DED = 4;
  localparam int unsigned F_LOST_RESET = 8;
  localparam int unsigned F_HAS_DATA = 9;
  localparam logic [31:0] FLAGS_DEFINED = 32'h3FF;
  localparam logic [31:0] FLAGS_LOST = 32'h100;

  // PPM order as coded in JOB_CFG.MODE, ENC_CTRL.MODE and the record
  localparam int MODE_M16 = 0;
  localparam int MODE_M32 = 1;
  localparam int MODE_M64 = 2;
  localparam int MODE_M128 = 3;
  localparam int RATE_12 = 0;
  localparam int RATE_23 = 1;

  // ring and sync
  localparam longint unsigned RING_BASE = 64'h0010_0000;
  localparam int unsigned ENTRY_BYTES = 2048;
  localparam int unsigned STATUS_OFFSET = 'h7E0;
  localparam int unsigned STATUS_BYTES = 32;
  localparam int unsigned WRITE_BEAT_BYTES = 16;
  localparam int unsigned BURST_BEATS = 16;
  localparam int unsigned LOSS_COUNT = 3;
  localparam int unsigned PULSE = 2;
  localparam int unsigned CYCLES_PER_CODEWORD_TARGET = 12_000;
  // beats that pass between the marker's last beat and o_irq, for the correlator and interrupt
  localparam int unsigned LOCK_LATENCY = 16;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         apb_rst_n = 1'b0;

  logic [N_APERTURE-1:0]                  ap_tvalid;
  logic [N_APERTURE-1:0]                  ap_tready;
  logic [N_APERTURE-1:0][     BEAT_W-1:0] ap_tdata;
  logic [N_APERTURE-1:0][ AP_TUSER_W-1:0] ap_tuser;
  logic                                   slot_tvalid;
  logic                                   slot_tready;
  logic [     BEAT_W-1:0]                 slot_tdata;
  logic [      LANES-1:0]                 slot_tuser;
  beat_num_t                              slot_beat_num;
  logic         data_tvalid;
  logic         data_tready;
  logic [ 63:0] data_tdata;
  logic [  7:0] data_tkeep;
  logic         data_tlast;
  logic         tx_tvalid;
  logic         tx_tready;
  logic [ 63:0] tx_tdata;
  logic         tx_tlast;
  logic         awvalid;
  logic         awready;
  logic [ 39:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic [  3:0] awid;
  logic [  3:0] awcache;
  logic [  2:0] awprot;
  logic         wvalid;
  logic         wready;
  logic [127:0] wdata;
  logic [ 15:0] wstrb;
  logic         wlast;
  logic         bvalid;
  logic         bready;
  logic [  1:0] bresp;
  logic [  3:0] bid;
  logic         psel;
  logic         penable;
  logic         pwrite;
  logic [ 11:0] paddr;
  logic [ 31:0] pwdata;
  logic [  3:0] pstrb;
  logic [  2:0] pprot;
  logic         pready;
  logic [ 31:0] prdata;
  logic         pslverr;
  logic         irq;

  string        test_name = "smoke";
  int unsigned  seed = 1;
  int unsigned  beat_start = 0;
  logic  [31:0] rng = 32'h1;

  // one cycle count for every monitor. It is stepped in the clock process ahead of the rising
  // edge, so every block triggered by that edge reads the same value whatever its order.
  longint unsigned cycle = 0;

  always begin
    #1;
    if (!clk) cycle++;
    clk = !clk;
  end

  apz_scppm #(
      .N_APERTURE(N_APERTURE)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_ap_tvalid  (ap_tvalid),
      .o_ap_tready  (ap_tready),
      .i_ap_tdata   (ap_tdata),
      .i_ap_tuser   (ap_tuser),
      .i_data_tvalid(data_tvalid),
      .o_data_tready(data_tready),
      .i_data_tdata (data_tdata),
      .i_data_tkeep (data_tkeep),
      .i_data_tlast (data_tlast),
      .o_tx_tvalid  (tx_tvalid),
      .i_tx_tready  (tx_tready),
      .o_tx_tdata   (tx_tdata),
      .o_tx_tlast   (tx_tlast),
      .o_m_awvalid  (awvalid),
      .i_m_awready  (awready),
      .o_m_awaddr   (awaddr),
      .o_m_awlen    (awlen),
      .o_m_awsize   (awsize),
      .o_m_awburst  (awburst),
      .o_m_awid     (awid),
      .o_m_awcache  (awcache),
      .o_m_awprot   (awprot),
      .o_m_wvalid   (wvalid),
      .i_m_wready   (wready),
      .o_m_wdata    (wdata),
      .o_m_wstrb    (wstrb),
      .o_m_wlast    (wlast),
      .i_m_bvalid   (bvalid),
      .o_m_bready   (bready),
      .i_m_bresp    (bresp),
      .i_m_bid      (bid),
      .i_apb_psel   (psel),
      .i_apb_penable(penable),
      .i_apb_pwrite (pwrite),
      .i_apb_paddr  (paddr),
      .i_apb_pwdata (pwdata),
      .i_apb_pstrb  (pstrb),
      .i_apb_pprot  (pprot),
      .o_apb_pready (pready),
      .o_apb_prdata (prdata),
      .o_apb_pslverr(pslverr),
      .o_irq        (irq)
  );

  apz_tb_watchdog #(
      .LIMIT(64'd400_000)
  ) u_watchdog (
      .i_clk(clk)
  );

  apz_tb_axis_source #(
      .SEED(32'd101)
  ) u_slot_source (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_tvalid(slot_tvalid),
      .i_tready(slot_tready),
      .o_tdata   (slot_tdata),
      .o_tuser   (slot_tuser),
      .o_beat_num(slot_beat_num)
  );

  // aperture 0 carries the slot source, and apertures 1 and up idle or carry noise while AP_CTRL
  // leaves them disabled
  int unsigned                                 ap_noise_percent = 0;
  logic        [          31:0]                 ap_noise_rng = 32'h5EED_0A9E;
  logic        [N_APERTURE-1:0]                 noise_tvalid = '0;
  logic        [N_APERTURE-1:0][    BEAT_W-1:0] noise_tdata = '0;
  logic        [N_APERTURE-1:0][AP_TUSER_W-1:0] noise_tuser = '0;

  always @(posedge clk) begin
    for (int a = 1; a < N_APERTURE; a++) begin
      if (!noise_tvalid[a] || ap_tready[a]) begin
        ap_noise_rng = rng_next(ap_noise_rng);
        noise_tvalid[a] <= rng_percent(ap_noise_rng, ap_noise_percent);
        ap_noise_rng = rng_next(ap_noise_rng);
        noise_tdata[a][31:0] <= ap_noise_rng;
        ap_noise_rng = rng_next(ap_noise_rng);
        noise_tdata[a][63:32] <= ap_noise_rng;
        ap_noise_rng = rng_next(ap_noise_rng);
        noise_tuser[a] <= ap_noise_rng;
      end
    end
  end

  // the aperture tests drive every aperture themselves
  bit                                     ap_drive_on = 1'b0;
  logic [N_APERTURE-1:0]                  ap_drive_tvalid;
  logic [N_APERTURE-1:0][     BEAT_W-1:0] ap_drive_tdata;
  logic [N_APERTURE-1:0][ AP_TUSER_W-1:0] ap_drive_tuser;

  always_comb begin
    ap_tvalid = noise_tvalid;
    ap_tdata = noise_tdata;
    ap_tuser = noise_tuser;
    ap_tvalid[0] = slot_tvalid;
    ap_tdata[0] = slot_tdata;
    ap_tuser[0] = {slot_beat_num, slot_tuser};
    if (ap_drive_on) begin
      ap_tvalid = ap_drive_tvalid;
      ap_tdata  = ap_drive_tdata;
      ap_tuser  = ap_drive_tuser;
    end
  end
  assign slot_tready = ap_tready[0];

  // Beats of aperture 0 as the ingest takes them, COMBINE_LAT cycles after the port. The count
  // includes the beats that a datapath reset discards on their way, so that it keeps to the beat
  // positions of the feed, and it runs behind the port count by nothing at the end of such a
  // reset, since the port takes no beat during its COMBINE_LAT cycles.
  logic [COMBINE_LAT-1:0] slot_ingest_pipe = '0;
  logic                   slot_ingest;

  always @(posedge clk) begin
    if (!rst_n) slot_ingest_pipe <= '0;
    else slot_ingest_pipe <= {slot_ingest_pipe[COMBINE_LAT-2:0], slot_tvalid && slot_tready};
  end
  assign slot_ingest = slot_ingest_pipe[COMBINE_LAT-1];

  apz_tb_frame_source #(
      .SEED(32'd102)
  ) u_data_source (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_tvalid(data_tvalid),
      .i_tready(data_tready),
      .o_tdata (data_tdata),
      .o_tkeep (data_tkeep),
      .o_tlast (data_tlast)
  );

  apz_tb_axis_sink #(
      .DATA_W(BEAT_W),
      .SEED  (32'd103)
  ) u_tx_sink (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_tvalid(tx_tvalid),
      .o_tready(tx_tready),
      .i_tdata (tx_tdata),
      .i_tlast (tx_tlast)
  );

  apz_tb_axi_slave #(
      .SEED(32'd104)
  ) u_memory (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awvalid(awvalid),
      .o_awready(awready),
      .i_awaddr (awaddr),
      .i_awlen  (awlen),
      .i_awsize (awsize),
      .i_awburst(awburst),
      .i_awid   (awid),
      .i_awcache(awcache),
      .i_awprot (awprot),
      .i_wvalid (wvalid),
      .o_wready (wready),
      .i_wdata  (wdata),
      .i_wstrb  (wstrb),
      .i_wlast  (wlast),
      .o_bvalid (bvalid),
      .i_bready (bready),
      .o_bresp  (bresp),
      .o_bid    (bid)
  );

  // the driver has its own reset, so that it can place an access next to the hard reset
  apz_tb_apb_driver u_apb (
      .i_clk    (clk),
      .i_rst_n  (apb_rst_n),
      .o_psel   (psel),
      .o_penable(penable),
      .o_pwrite (pwrite),
      .o_paddr  (paddr),
      .o_pwdata (pwdata),
      .o_pstrb  (pstrb),
      .o_pprot  (pprot),
      .i_pready (pready),
      .i_prdata (prdata),
      .i_pslverr(pslverr)
  );

  `include "dv/tb/top/tb_top_records.svh"
  `include "dv/tb/top/tb_top_feed.svh"
  `include "dv/tb/top/tb_top_tests.svh"
  `include "dv/tb/top/tb_top_loopback.svh"
  `include "dv/tb/top/tb_top_modes.svh"
  `include "dv/tb/top/tb_top_sync.svh"
  `include "dv/tb/top/tb_top_jobs.svh"
  `include "dv/tb/top/tb_top_resets.svh"
  `include "dv/tb/top/tb_top_stops.svh"
  `include "dv/tb/top/tb_top_corner.svh"
  `include "dv/tb/top/tb_top_encoder.svh"
  `include "dv/tb/top/tb_top_mix.svh"
  `include "dv/tb/top/tb_top_rules.svh"
  `include "dv/tb/top/tb_top_faults.svh"
  `include "dv/tb/top/tb_top_burst.svh"
  `include "dv/tb/top/tb_top_abort.svh"
  `include "dv/tb/top/tb_top_collide.svh"
  `include "dv/tb/top/tb_top_meet.svh"
  `include "dv/tb/top/tb_top_ap.svh"
  `include "dv/tb/top/tb_top_gaps.svh"
  `include "dv/tb/top/tb_top_timeout.svh"
  `include "dv/tb/top/tb_top_flywheel.svh"
  `include "dv/tb/top/tb_top_verify.svh"
  `include "dv/tb/top/tb_top_falsehit.svh"
  `include "dv/tb/top/tb_top_early.svh"
  `include "dv/tb/top/tb_top_discard.svh"

  // extrinsics of every pass against the model, from the codeword the ingest forwarded
  bind apz_scppm apz_ext_check #(
      .N_APERTURE(N_APERTURE)
  ) u_ext_check (
      .i_clk        (i_clk),
      .i_rst_n      (dp_rst_n),
      .i_fe_valid   (fe_valid),
      .i_fe_data    (fe_data),
      .i_fe_erased  (fe_erased),
      .i_fe_cw_first(fe_cw_first),
      .i_fe_cw_last (fe_cw_last),
      .i_fe_commit  (fe_commit),
      .i_fe_desc    (fe_desc),
      .i_fe_discard (fe_discard),
      .i_fe_lost    (fe_lost),
      .i_in_start   (in_start),
      .i_in_slot    (in_slot),
      .i_in_buf     (in_buf),
      .i_in_desc    (in_desc),
      .i_in_first   (in_first),
      .i_in_cancel  (in_cancel),
      .i_in_done    (in_done),
      .i_out_start  (out_start),
      .i_out_slot   (out_slot),
      .i_out_desc   (out_desc),
      .i_out_first  (out_first),
      .i_out_cancel (out_cancel),
      .i_out_done   (out_done),
      .i_in_wr_valid(in_wr_valid),
      .i_in_wr_slot (in_wr_slot),
      .i_in_wr_mode (in_wr_mode),
      .i_in_wr_sym  (in_wr_sym),
      .i_in_wr_mask (in_wr_mask),
      .i_in_wr_llr  (in_wr_llr),
      .i_ol_wr_valid(ol_wr_valid),
      .i_ol_wr_slot (ol_wr_slot),
      .i_ol_wr_pos  (ol_wr_pos),
      .i_ol_wr_mask (ol_wr_mask),
      .i_ol_wr_llr  (ol_wr_llr),
      .i_il_inj_arm   (il_inj_arm),
      .i_il_inj_double(il_inj_double),
      .i_il_ecc_ded   (il_ecc_ded),
      .i_il_ecc_slot  (il_ecc_slot),
      .i_ch_ecc_ded   (ch_ecc_ded),
      .i_ch_ecc_buf   (ch_ecc_buf)
  );

  // ports that are constant in every state
  a_bready_high :
  assert property (@(posedge clk) disable iff (!rst_n) bready)
  else fail("top: bready low");
  a_apb_pready_high :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> pready)
  else fail("top: pready low");
  a_tx_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !user_frames_sent || loopback_on |->
      !tx_tvalid)
  else fail("top: encoded output offered without user frames or in loopback");

  // no port accepts or offers while the hard reset is asserted
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n && reset_cycles > 0 |->
      ap_tready == '0 && !data_tready && !tx_tvalid && !awvalid && !wvalid && !irq)
  else fail("top: a port accepts or offers during the hard reset");

  // the aperture inputs are never back-pressured, so their ready bits move together
  a_ap_ready_together :
  assert property (@(posedge clk) ap_tready == '0 || ap_tready == '1)
  else fail($sformatf("top: o_ap_tready 0x%0h, neither all low nor all high", ap_tready));

  // Test dispatch. The tests are spread over several initial blocks, each a coroutine of its own,
  // because gcc needs most of the build time and up to 8 GB for one coroutine holding every test.
  // The last block waits until the others have declined the name, so that it alone fails an
  // unknown test.
  localparam int unsigned DISPATCH_BLOCKS = 4;
  bit          prologue_done = 1'b0;
  int unsigned dispatch_declined = 0;

  task automatic dispatch_close();
    if (dispatch_declined != DISPATCH_BLOCKS - 2)
      fail($sformatf("test %s is dispatched by more than one block", test_name));
    u_dut.u_ext_check.report();
    finish();
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    rng = 32'(seed) ^ 32'h9E37_79B9;
    beat_start = int'(rng_next(rng ^ 32'h0000_BEA7) & 32'hFFFF);
    void'($value$plusargs("beat_start=%d", beat_start));
    u_slot_source.first_beat_num = 16'(beat_start);
    void'($value$plusargs("ap_noise=%d", ap_noise_percent));
    $display("aperture 0 beats numbered from %0d, noise on %0d disabled apertures at %0d%%",
             u_slot_source.first_beat_num, N_APERTURE - 1, ap_noise_percent);
    repeat (4) @(posedge clk);
    apb_rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    prologue_done = 1'b1;
  end

  initial begin
    automatic bit known = 1'b1;
    wait (prologue_done);
    @(posedge clk);
    case (test_name)
      "smoke": test_smoke();
      "decode": test_decode();
      "axi-stall": test_axi_stall();
      "resets": test_resets();
      "errors": test_errors();
      "lock-time": test_lock_time();
      "throughput": test_throughput();
      "loopback": test_loopback();
      "modes": test_modes();
      "slip-m16": test_slip_m16();
      "slip-m128-early": test_slip_m128_early();
      "slip-m128-late": test_slip_m128_late();
      "loopback-switch": test_loopback_switch();
      "lock-time-m32": test_lock_time_m32();
      "lock-time-m64": test_lock_time_m64();
      "lock-time-m128": test_lock_time_m128();
      "sync-loss": test_sync_loss();
      "errors-128": test_errors_128();
      "errors-128-sync": test_errors_128_sync();
      "errors-128-stall": test_errors_128_stall();
      "jobs": test_job_change(MODE_M16, RATE_12, MODE_M128, RATE_23, 950, 16, CHANGE_COUNT);
      "jobs-64": test_job_change(MODE_M64, RATE_12, MODE_M32, RATE_23, 700, 10, CHANGE_COUNT);
      "timeout-halt-cycle": test_gap_timeout_halt();
      "verify-slip": test_verify_slip();
      "falsehit-verify": test_falsehit_verify();
      "early-slip": test_early_slip();
      default: known = 1'b0;
    endcase
    if (known) dispatch_close();
    else dispatch_declined++;
  end

  initial begin
    automatic bit known = 1'b1;
    wait (prologue_done);
    @(posedge clk);
    case (test_name)
      "jobs-gap": test_job_change(MODE_M16, RATE_12, MODE_M128, RATE_23, 950, 16, CHANGE_COUNT, 20);
      "jobs-abort": test_job_change(MODE_M16, RATE_12, MODE_M128, RATE_23, 950, 16, CHANGE_ABORT);
      "jobs-flush": test_job_change(MODE_M64, RATE_12, MODE_M32, RATE_23, 700, 10, CHANGE_FLUSH);
      "abort-decoded": test_abort_decoded();
      "cancel": test_cancel();
      "axi-err": test_axi_err();
      "bresp-timeout": test_bresp_timeout();
      "ring-full": test_ring_full();
      "irq": test_irq();
      "loopback-stall": test_loopback_stall();
      "reset": test_reset();
      "soft-reset": test_soft_reset();
      "first-cw": test_first_cw();
      "ecc": test_ecc();
      "cancel-late": test_cancel_late();
      "overflow": test_overflow();
      "erasure": test_erasure();
      "sync-burst": test_sync_burst();
      "encoder": test_encoder();
      "encoder-modes": test_encoder_modes();
      "mix": test_mix();
      "drop-order": test_drop_order();
      "flywheel-verify": test_gap_flywheel_verify();
      "second-slip": test_gap_second_slip();
      "falsehit-false": test_falsehit_false();
      "early-false": test_early_false();
      "discard": test_discard();
      default: known = 1'b0;
    endcase
    if (known) dispatch_close();
    else dispatch_declined++;
  end

  initial begin
    automatic bit known = 1'b1;
    wait (prologue_done);
    @(posedge clk);
    case (test_name)
      "enable-pause": test_enable_pause();
      "late-error": test_late_error();
      "inj-arm": test_inj_arm();
      "soft-stuck": test_soft_stuck();
      "loss-zero": test_loss_zero();
      "faults": test_faults();
      "sync-hysteresis": test_sync_hysteresis();
      "fault-mix": test_fault_mix();
      "erased-limit": test_erased_limit();
      "fault-change": test_fault_change();
      "sync-reset": test_sync_reset();
      "inj-own": test_inj_own();
      "busy-fill": test_busy_fill();
      "enc-soft": test_enc_soft();
      "resp-drain": test_resp_drain();
      "ring-move": test_ring_move();
      "enable-commit": test_enable_commit();
      "burst-limit": test_burst_limit();
      "abort-twice": test_abort_waiting(ABORT_TWICE);
      "abort-behind": test_abort_waiting(ABORT_BEHIND);
      "abort-other": test_abort_waiting(ABORT_OTHER);
      "relock-busy": test_relock_busy();
      "relock-ring-full": test_relock_ring_full();
      "relock-two-slips": test_relock_two_slips();
      "record-limit": test_record_limit();
      "record-limit-lost": test_record_limit_lost();
      "revert-busy": test_revert_busy();
      "soft-halt-cycle": test_gap_soft_halt();
      "bresp-halt-cycle": test_gap_bresp_halt();
      "verify-miss-busy": test_verify_miss_busy();
      "falsehit-flywheel": test_falsehit_flywheel();
      default: known = 1'b0;
    endcase
    if (known) dispatch_close();
    else dispatch_declined++;
  end

  initial begin
    wait (prologue_done);
    @(posedge clk);
    wait (dispatch_declined == DISPATCH_BLOCKS - 1);
    case (test_name)
      "collide-jobs": test_collide_jobs();
      "collide-soft": test_collide_soft();
      "collide-inj": test_collide_inj();
      "collide-ring": test_collide_ring();
      "abort-soft": test_abort_soft();
      "ring-first": test_ring_first();
      "inj-release": test_inj_release();
      "abort-end": test_stop_at_pass(STOP_ABORT);
      "wdog-end": test_stop_at_pass(STOP_WDOG_NOW);
      "wdog-write": test_stop_at_pass(STOP_WDOG_BOUND);
      "wdog-zero": test_stop_at_pass(STOP_WDOG_ZERO);
      "enable-set": test_enable_set();
      "loopback-commit": test_loopback_commit();
      "flush-provisional": test_flush_provisional();
      "bresp-write": test_bresp_write();
      "ap-skew": test_ap_skew();
      "ap-gain": test_ap_gain();
      "ap-silent": test_ap_silent();
      "ap-jump": test_ap_jump();
      "ap-burst": test_ap_burst();
      "ap-deadtime": test_ap_deadtime();
      "ap-jobs": test_ap_jobs();
      "ap-restart": test_ap_restart();
      "ap-throughput": test_ap_throughput();
      "ap-lock-time": test_ap_lock_time();
      "late-okay": test_gap_late_okay();
      "hit-last-beat": test_gap_hit_last_beat();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    u_dut.u_ext_check.report();
    finish();
  end

endmodule
