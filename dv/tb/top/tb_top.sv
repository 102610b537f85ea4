module tb_top;
  import apz_pkg::*;
  import apz_tb_pkg::*;
  import apz_model_pkg::*;

  // register offsets
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_JOB_CFG = 12'h020;
  localparam logic [11:0] REG_JOB_LLR = 12'h024;
  localparam logic [11:0] REG_JOB_COUNT = 12'h028;
  localparam logic [11:0] REG_JOB_CMD = 12'h02C;
  localparam logic [11:0] REG_RING_BASE_LO = 12'h050;
  localparam logic [11:0] REG_RING_BASE_HI = 12'h054;
  localparam logic [11:0] REG_RING_ENTRIES = 12'h058;
  localparam logic [11:0] REG_RING_WR_IDX = 12'h060;
  localparam logic [11:0] REG_UNMAPPED = 12'h0FC;
  localparam logic [31:0] ID_VALUE = 32'h4150_5A01;

  localparam longint unsigned RING_BASE = 64'h0000_8000;
  localparam int unsigned RING_ENTRY_BYTES = 2048;
  localparam int unsigned STATUS_OFFSET = 12'h7E0;
  localparam int unsigned SMOKE_FRAMES = 4;
  localparam int unsigned SMOKE_RECORDS = 3;
  localparam logic [7:0] SMOKE_JOB = 8'd5;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;

  logic         slot_tvalid;
  logic         slot_tready;
  logic [ 63:0] slot_tdata;
  logic [ 15:0] slot_tuser;
  logic         data_tvalid;
  logic         data_tready;
  logic [ 63:0] data_tdata;
  logic [ 15:0] data_tuser;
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

  always #1 clk = !clk;

  apz_scppm u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_slot_tvalid(slot_tvalid),
      .o_slot_tready(slot_tready),
      .i_slot_tdata (slot_tdata),
      .i_slot_tuser (slot_tuser),
      .i_data_tvalid(data_tvalid),
      .o_data_tready(data_tready),
      .i_data_tdata (data_tdata),
      .i_data_tkeep (data_tuser[7:0]),
      .i_data_tlast (data_tuser[8]),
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
      .o_tdata (slot_tdata),
      .o_tuser (slot_tuser)
  );

  // the user frame stream carries tkeep and tlast in the source's user field
  apz_tb_axis_source #(
      .SEED(32'd102)
  ) u_data_source (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_tvalid(data_tvalid),
      .i_tready(data_tready),
      .o_tdata (data_tdata),
      .o_tuser (data_tuser)
  );

  apz_tb_axis_sink #(
      .DATA_W(64),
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

  apz_tb_apb_driver u_apb (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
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

  // ports that are constant in every state
  a_bready_high :
  assert property (@(posedge clk) disable iff (!rst_n) bready)
  else fail("top: bready low");
  a_apb_pready_high :
  assert property (@(posedge clk) disable iff (!rst_n) pready)
  else fail("top: pready low");

  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    logic slverr;
    u_apb.write(addr, data, 4'hF, slverr);
    check_eq(slverr, 0, $sformatf("pslverr on the write to 0x%03h", addr));
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    logic slverr;
    u_apb.read(addr, data, slverr);
    check_eq(slverr, 0, $sformatf("pslverr on the read of 0x%03h", addr));
  endtask

  // frames from the model, queued as slot beats with a clean channel
  function automatic int new_frame(input int seed);
    int h;
    int beats;
    h = apz_m_new(4, 0, NZ_MAX, LLR_W, SM_W, N_OUTER, WIN_LEN);
    apz_m_data_random(h, seed);
    apz_m_encode(h);
    apz_m_channel_clean(h, 1);
    beats = apz_m_frame_beats(h);
    for (int beat = 0; beat < beats; beat++) begin
      logic [63:0] data;
      logic [15:0] erased;
      data = '0;
      erased = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        data = set_lane(data, lane, apz_m_rx_count(h, beat, lane));
        erased[lane] = 1'(apz_m_rx_erased(h, beat, lane));
      end
      u_slot_source.push(data, erased);
    end
    return h;
  endfunction

  function automatic void check_record(input int unsigned entry, input int h,
                                       input int unsigned seq);
    longint unsigned base;
    longint unsigned status;
    int unsigned     bytes;
    int unsigned     differ;
    logic     [31:0] flags;
    base = RING_BASE + RING_ENTRY_BYTES * entry;
    status = base + STATUS_OFFSET;
    bytes = apz_m_data_bytes(h);
    differ = 0;
    for (int i = 0; i < bytes; i++) if (u_memory.read_byte(base + i) != 8'(apz_m_data_byte(h, i))) differ++;
    check_eq(differ, 0, $sformatf("record %0d: frame bytes differing from the model", entry));
    check_eq({u_memory.read_byte(status + 1), u_memory.read_byte(status)}, seq,
             $sformatf("record %0d: SEQ", entry));
    check_eq(u_memory.read_byte(status + 2), SMOKE_JOB, $sformatf("record %0d: JOB", entry));
    flags = u_memory.read_u32(status + 8);
    check_eq(flags, 32'h203, $sformatf("record %0d: FLAGS (GOOD, CRC_OK, HAS_DATA)", entry));
    check_eq({u_memory.read_byte(status + 13), u_memory.read_byte(status + 12)}, bytes,
             $sformatf("record %0d: LENGTH", entry));
  endfunction

  // reset, registers, one job of clean M = 16 codewords into the ring
  task automatic test_smoke();
    logic [31:0] data;
    logic        slverr;
    int          frames[SMOKE_FRAMES];
    int unsigned polls;

    reg_read(REG_ID, data);
    check_eq(data, ID_VALUE, "ID register");
    u_apb.read(REG_UNMAPPED, data, slverr);
    check_eq(slverr, 1, "pslverr on an unmapped read");
    check_eq(slot_tready, 1, "slot input ready after reset");

    reg_write(REG_RING_BASE_LO, 32'(RING_BASE));
    reg_write(REG_RING_BASE_HI, 32'h0);
    reg_write(REG_RING_ENTRIES, 32'd16);
    reg_write(REG_JOB_CFG, {SMOKE_JOB, 11'd0, 5'd8, 2'd0, 1'b1, 1'b0, 2'd0, 2'd0});
    reg_write(REG_JOB_LLR, {4'd0, 12'd40, 8'd0, 8'd40});
    reg_write(REG_JOB_COUNT, 32'd0);
    reg_write(REG_JOB_CMD, 32'h1);
    reg_write(REG_CTRL, 32'h1);

    for (int i = 0; i < SMOKE_FRAMES; i++) frames[i] = new_frame(i + 1);

    polls = 0;
    data = 0;
    while (data < SMOKE_RECORDS && polls < 2000) begin
      wait_cycles(100);
      reg_read(REG_RING_WR_IDX, data);
      polls++;
    end
    check(data >= SMOKE_RECORDS, "records written");
    for (int i = 0; i < SMOKE_RECORDS; i++) check_record(i, frames[i], i);
    for (int i = 0; i < SMOKE_FRAMES; i++) apz_m_free(frames[i]);
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    wait_cycles(8);
    rst_n = 1'b1;
    case (test_name)
      "smoke": test_smoke();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    finish();
  end

endmodule
