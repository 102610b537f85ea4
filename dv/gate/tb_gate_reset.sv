`timescale 1ns / 1ps

module tb_gate_reset;

  localparam integer RESET_CYCLES = 16;
  localparam integer WATCH_CYCLES = 400;
  localparam integer CONTROLS = 14;

  reg             clk = 1'b0;
  reg             rst_n = 1'b0;

  reg             apb_psel = 1'b0;
  reg             apb_penable = 1'b0;
  reg             apb_pwrite = 1'b0;
  reg     [ 11:0] apb_paddr = 12'h000;
  reg     [ 31:0] apb_pwdata = 32'h0;
  reg     [  3:0] apb_pstrb = 4'h0;

  wire    [  3:0] ap_tready;
  wire            data_tready;
  wire            tx_tvalid;
  wire    [ 63:0] tx_tdata;
  wire            tx_tlast;
  wire            m_awvalid;
  wire    [ 39:0] m_awaddr;
  wire    [  7:0] m_awlen;
  wire    [  2:0] m_awsize;
  wire    [  1:0] m_awburst;
  wire    [  3:0] m_awid;
  wire    [  3:0] m_awcache;
  wire    [  2:0] m_awprot;
  wire            m_wvalid;
  wire    [127:0] m_wdata;
  wire    [ 15:0] m_wstrb;
  wire            m_wlast;
  wire            m_bready;
  wire            apb_pready;
  wire    [ 31:0] apb_prdata;
  wire            apb_pslverr;
  wire            irq;

  integer         errors = 0;
  integer         cycle = 0;
  reg             watching = 1'b0;

  always #5 clk = ~clk;

  // inputs idle: no valid, every ready high, apb idle
  apz_scppm u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_ap_tvalid  (4'h0),
      .o_ap_tready  (ap_tready),
      .i_ap_tdata   (256'h0),
      .i_ap_tuser   (128'h0),
      .i_data_tvalid(1'b0),
      .o_data_tready(data_tready),
      .i_data_tdata (64'h0),
      .i_data_tkeep (8'h0),
      .i_data_tlast (1'b0),
      .o_tx_tvalid  (tx_tvalid),
      .i_tx_tready  (1'b1),
      .o_tx_tdata   (tx_tdata),
      .o_tx_tlast   (tx_tlast),
      .o_m_awvalid  (m_awvalid),
      .i_m_awready  (1'b1),
      .o_m_awaddr   (m_awaddr),
      .o_m_awlen    (m_awlen),
      .o_m_awsize   (m_awsize),
      .o_m_awburst  (m_awburst),
      .o_m_awid     (m_awid),
      .o_m_awcache  (m_awcache),
      .o_m_awprot   (m_awprot),
      .o_m_wvalid   (m_wvalid),
      .i_m_wready   (1'b1),
      .o_m_wdata    (m_wdata),
      .o_m_wstrb    (m_wstrb),
      .o_m_wlast    (m_wlast),
      .i_m_bvalid   (1'b0),
      .o_m_bready   (m_bready),
      .i_m_bresp    (2'b00),
      .i_m_bid      (4'h0),
      .i_apb_psel   (apb_psel),
      .i_apb_penable(apb_penable),
      .i_apb_pwrite (apb_pwrite),
      .i_apb_paddr  (apb_paddr),
      .i_apb_pwdata (apb_pwdata),
      .i_apb_pstrb  (apb_pstrb),
      .i_apb_pprot  (3'b000),
      .o_apb_pready (apb_pready),
      .o_apb_prdata (apb_prdata),
      .o_apb_pslverr(apb_pslverr),
      .o_irq        (irq)
  );

  wire [CONTROLS-1:0] controls = {
    ap_tready,
    data_tready,
    tx_tvalid,
    tx_tlast,
    m_awvalid,
    m_wvalid,
    m_wlast,
    m_bready,
    apb_pready,
    apb_pslverr,
    irq
  };

  function [8*16-1:0] control_name(input integer index);
    case (index)
      13: control_name = "o_ap_tready[3]";
      12: control_name = "o_ap_tready[2]";
      11: control_name = "o_ap_tready[1]";
      10: control_name = "o_ap_tready[0]";
      9: control_name = "o_data_tready";
      8: control_name = "o_tx_tvalid";
      7: control_name = "o_tx_tlast";
      6: control_name = "o_m_awvalid";
      5: control_name = "o_m_wvalid";
      4: control_name = "o_m_wlast";
      3: control_name = "o_m_bready";
      2: control_name = "o_apb_pready";
      1: control_name = "o_apb_pslverr";
      default: control_name = "o_irq";
    endcase
  endfunction

  // every control output known in every cycle out of reset
  integer unknown_cycles[0:CONTROLS-1];
  integer first_unknown [0:CONTROLS-1];
  integer i;

  initial begin
    for (i = 0; i < CONTROLS; i = i + 1) begin
      unknown_cycles[i] = 0;
      first_unknown[i]  = 0;
    end
  end

  always @(negedge clk) begin
    if (watching) begin
      cycle = cycle + 1;
      for (i = 0; i < CONTROLS; i = i + 1) begin
        if (controls[i] !== 1'b0 && controls[i] !== 1'b1) begin
          if (unknown_cycles[i] == 0) first_unknown[i] = cycle;
          unknown_cycles[i] = unknown_cycles[i] + 1;
        end
      end
    end
  end

  task report_unknown;
    integer k;
    begin
      for (k = CONTROLS - 1; k >= 0; k = k - 1) begin
        if (unknown_cycles[k] != 0) begin
          errors = errors + 1;
          $display("gate: %0s unknown in %0d of %0d cycles out of reset, first in cycle %0d",
                   control_name(k), unknown_cycles[k], cycle, first_unknown[k]);
        end
      end
    end
  endtask

  task expect_level(input [8*16-1:0] name, input actual, input expected);
    begin
      if (actual !== expected) begin
        errors = errors + 1;
        $display("gate: %0s is %b after reset, expected %b", name, actual, expected);
      end
    end
  endtask

  // apb transfer, response sampled in the access phase
  task apb_access(input write, input [11:0] address, input [31:0] wdata, input [3:0] strobe,
                  input [31:0] expected, input expected_error, input [8*14-1:0] name);
    begin
      apb_psel    = 1'b1;
      apb_penable = 1'b0;
      apb_pwrite  = write;
      apb_paddr   = address;
      apb_pwdata  = wdata;
      apb_pstrb   = strobe;
      @(negedge clk);
      apb_penable = 1'b1;
      @(negedge clk);
      if (apb_pready !== 1'b1 || apb_pslverr !== expected_error
          || (!write && apb_prdata !== expected)) begin
        errors = errors + 1;
        $display("gate: %0s of %0s (0x%03h) gave 0x%08h pready %b pslverr %b, expected 0x%08h %b",
                 write ? "write" : "read", name, address, apb_prdata, apb_pready, apb_pslverr,
                 expected, expected_error);
      end
      apb_psel    = 1'b0;
      apb_penable = 1'b0;
      apb_pwrite  = 1'b0;
      apb_pstrb   = 4'h0;
      @(negedge clk);
    end
  endtask

  task apb_read(input [11:0] address, input [31:0] expected, input [8*14-1:0] name);
    apb_access(1'b0, address, 32'h0, 4'h0, expected, 1'b0, name);
  endtask

  integer counter;

  initial begin
    $display("gate: reset held for %0d cycles", RESET_CYCLES);
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n    = 1'b1;
    watching = 1'b1;
    repeat (WATCH_CYCLES) @(negedge clk);

    // reset levels of the ports
    expect_level("o_ap_tready[0]", ap_tready[0], 1'b1);
    expect_level("o_ap_tready[1]", ap_tready[1], 1'b1);
    expect_level("o_ap_tready[2]", ap_tready[2], 1'b1);
    expect_level("o_ap_tready[3]", ap_tready[3], 1'b1);
    expect_level("o_tx_tvalid", tx_tvalid, 1'b0);
    expect_level("o_m_awvalid", m_awvalid, 1'b0);
    expect_level("o_m_wvalid", m_wvalid, 1'b0);
    expect_level("o_m_bready", m_bready, 1'b1);
    expect_level("o_apb_pready", apb_pready, 1'b1);
    expect_level("o_apb_pslverr", apb_pslverr, 1'b0);
    expect_level("o_irq", irq, 1'b0);

    // reset values of the register map
    apb_read(12'h000, 32'h4150_5A01, "ID");
    apb_read(12'h008, 32'h0000_0000, "CTRL");
    apb_read(12'h00C, 32'h0000_0000, "STATUS");
    apb_read(12'h010, 32'h0000_0000, "IRQ_STATUS");
    apb_read(12'h014, 32'h0000_0000, "IRQ_ENABLE");
    apb_read(12'h020, 32'h0000_0820, "JOB_CFG");
    apb_read(12'h024, 32'h0028_0010, "JOB_LLR");
    apb_read(12'h028, 32'h0000_0000, "JOB_COUNT");
    apb_read(12'h030, 32'h0000_0000, "JOB_STATUS");
    apb_read(12'h038, 32'h0000_0000, "NEXT_SEQ");
    apb_read(12'h03C, 32'h0000_0000, "OLDEST_SEQ");
    apb_read(12'h040, 32'h0003_0000, "SYNC_CFG");
    apb_read(12'h044, 32'h0004_0000, "WDOG_CYCLES");
    apb_read(12'h048, 32'h0010_0000, "BRESP_TIMEOUT");
    apb_read(12'h050, 32'h0000_0000, "RING_BASE_LO");
    apb_read(12'h054, 32'h0000_0000, "RING_BASE_HI");
    apb_read(12'h058, 32'h0000_0010, "RING_ENTRIES");
    apb_read(12'h05C, 32'h0000_0000, "RING_RD_IDX");
    apb_read(12'h060, 32'h0000_0000, "RING_WR_IDX");
    apb_read(12'h064, 32'h0B0C_0E10, "SYNC_ACQ");
    apb_read(12'h068, 32'h0809_0A0D, "SYNC_LOCK");
    apb_read(12'h070, 32'h0000_1000, "ENC_CTRL");
    for (counter = 12'h100; counter <= 12'h140; counter = counter + 4) begin
      apb_read(counter, 32'h0, "error counter");
    end

    // errors, reserved bits and byte strobes
    apb_access(1'b0, 12'h0FC, 32'h0, 4'h0, 32'h0, 1'b1, "unmapped");
    apb_access(1'b0, 12'h800, 32'h0, 4'h0, 32'h0, 1'b1, "unmapped");
    apb_access(1'b1, 12'h000, 32'h1234_5678, 4'hF, 32'h0, 1'b1, "ID");
    apb_read(12'h000, 32'h4150_5A01, "ID");
    apb_access(1'b1, 12'h050, 32'hDEAD_BEEF, 4'hF, 32'h0, 1'b0, "RING_BASE_LO");
    apb_read(12'h050, 32'hDEAD_B800, "RING_BASE_LO");
    apb_access(1'b1, 12'h054, 32'h1234_56A5, 4'h1, 32'h0, 1'b0, "RING_BASE_HI");
    apb_read(12'h054, 32'h0000_00A5, "RING_BASE_HI");
    apb_access(1'b1, 12'h044, 32'h1234_5678, 4'h5, 32'h0, 1'b0, "WDOG_CYCLES");
    apb_read(12'h044, 32'h0034_0078, "WDOG_CYCLES");
    report_unknown();

    if (errors == 0) begin
      $display("gate: PASS, %0d cycles out of reset with every control output known", cycle);
    end else begin
      $display("gate: FAIL, %0d errors", errors);
    end
    $finish;
  end

endmodule
