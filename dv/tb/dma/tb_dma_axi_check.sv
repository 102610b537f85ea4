// axi4 write-channel rules checked on the slave side; failures are counted for the test summary
module tb_dma_axi_check (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_soft_req,
    input  logic         i_awvalid,
    input  logic         i_awready,
    input  logic [ 39:0] i_awaddr,
    input  logic [  7:0] i_awlen,
    input  logic [  2:0] i_awsize,
    input  logic [  1:0] i_awburst,
    input  logic [  3:0] i_awid,
    input  logic [  3:0] i_awcache,
    input  logic [  2:0] i_awprot,
    input  logic         i_wvalid,
    input  logic         i_wready,
    input  logic [127:0] i_wdata,
    input  logic [ 15:0] i_wstrb,
    input  logic         i_wlast,
    input  logic         i_bvalid,
    input  logic         i_bready,
    output int           o_errors,
    output int           o_drain_beats
);

  int           errors = 0;
  int           drain_beats = 0;
  int           len_queue       [$];
  int           beat;
  logic         aw_hold;
  logic         w_hold;
  logic [ 39:0] awaddr_q;
  logic [  7:0] awlen_q;
  logic [127:0] wdata_q;
  logic [ 15:0] wstrb_q;
  logic         wlast_q;
  logic         soft_q;

  assign o_errors = errors;
  assign o_drain_beats = drain_beats;

  function automatic void fail(input string what);
    errors++;
    if (errors <= 20) $display("AXI CHECK FAIL at %0t: %s", $time, what);
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      len_queue.delete();
      beat <= 0;
      aw_hold <= 1'b0;
      w_hold <= 1'b0;
      soft_q <= 1'b0;
    end else begin
      // valid held and payload stable until the handshake
      if (aw_hold && !i_awvalid) fail("awvalid dropped before awready");
      if (aw_hold && i_awvalid && (i_awaddr != awaddr_q || i_awlen != awlen_q))
        fail("address payload changed before awready");
      if (w_hold && !i_wvalid) fail("wvalid dropped before wready");
      if (w_hold && i_wvalid && (i_wdata != wdata_q || i_wstrb != wstrb_q || i_wlast != wlast_q))
        fail("data payload changed before wready");
      if ($isunknown({i_awvalid, i_wvalid, i_bready})) fail("unknown valid or ready");

      // burst attributes
      if (i_awvalid) begin
        if (i_awsize != 3'd4) fail("awsize not 16 bytes");
        if (i_awburst != 2'b01) fail("awburst not INCR");
        if (i_awid != 4'd0 || i_awcache != 4'b0011 || i_awprot != 3'b000)
          fail("awid, awcache or awprot not as specified");
        if (i_awlen > 8'd15) fail("burst longer than 16 beats");
        if (i_awaddr[3:0] != 4'd0) fail("unaligned burst address");
        if ((int'(i_awaddr[11:0]) + 16 * (int'(i_awlen) + 1)) > 4096) fail("burst crosses 4 KiB");
      end

      // beats per burst and wlast placement
      if (i_awvalid && i_awready) len_queue.push_back(int'(i_awlen));
      if (i_wvalid && i_wready) begin
        if (len_queue.size() == 0) begin
          fail("data beat before any address");
        end else begin
          if (i_wlast != (beat == len_queue[0])) fail("wlast misplaced");
          if (beat > len_queue[0]) fail("more beats than awlen + 1");
        end
        if (i_wlast) begin
          if (len_queue.size() > 0) void'(len_queue.pop_front());
          beat <= 0;
        end else begin
          beat <= beat + 1;
        end
      end

      // A beat first offered after the soft request was seen must carry no strobes. A beat that
      // was on the bus before the request may keep them.
      if (i_wvalid && !w_hold && soft_q) begin
        drain_beats <= drain_beats + 1;
        if (i_wstrb != '0) fail("drain beat with strobes set");
      end

      if (!i_bready) fail("bready low outside the hard reset");

      aw_hold  <= i_awvalid && !i_awready;
      w_hold   <= i_wvalid && !i_wready;
      awaddr_q <= i_awaddr;
      awlen_q  <= i_awlen;
      wdata_q  <= i_wdata;
      wstrb_q  <= i_wstrb;
      wlast_q  <= i_wlast;
      soft_q   <= i_soft_req;
    end
  end

  // the same rules as concurrent properties
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_awvalid && !i_awready |=>
      i_awvalid && $stable(
      i_awaddr
  ) && $stable(
      i_awlen
  ))
  else fail("awvalid property");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wvalid && !i_wready |=>
      i_wvalid && $stable(
      i_wdata
  ) && $stable(
      i_wstrb
  ) && $stable(
      i_wlast
  ))
  else fail("wvalid property");

endmodule
