module apz_tb_axi_check (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_awvalid,
    input logic         i_awready,
    input logic [ 39:0] i_awaddr,
    input logic [  7:0] i_awlen,
    input logic [  2:0] i_awsize,
    input logic [  1:0] i_awburst,
    input logic [  3:0] i_awid,
    input logic [  3:0] i_awcache,
    input logic [  2:0] i_awprot,
    input logic         i_wvalid,
    input logic         i_wready,
    input logic [127:0] i_wdata,
    input logic [ 15:0] i_wstrb,
    input logic         i_wlast,
    input logic         i_bvalid,
    input logic         i_bready,
    input logic [  1:0] i_bresp,
    input logic [  3:0] i_bid
);
  import apz_tb_pkg::*;

  localparam logic [2:0] BEAT_SIZE = 3'd4;
  localparam logic [1:0] BURST_INCR = 2'd1;

  logic            aw_hs;
  logic            w_hs;
  logic            b_hs;

  // burst bookkeeping, updated at every edge and read by the properties in the next cycle
  int unsigned     aw_lens            [$];
  int unsigned     w_lens             [$];
  longint unsigned aw_count = 0;
  longint unsigned w_bursts = 0;
  longint unsigned responses = 0;
  int unsigned     w_beat = 0;
  logic            cur_known = 1'b0;
  int unsigned     cur_len = 0;
  logic            next_aw_done = 1'b0;
  int unsigned     next_aw_wlen = 0;
  logic            next_aw_inprog = 1'b0;
  longint unsigned completed = 0;
  int unsigned     reset_cycles = 0;

  assign aw_hs = i_awvalid && i_awready;
  assign w_hs  = i_wvalid && i_wready;
  assign b_hs  = i_bvalid && i_bready;

  always @(posedge i_clk) begin
    reset_cycles = i_rst_n ? 0 : reset_cycles + 1;
    if (!i_rst_n) begin
      aw_lens.delete();
      w_lens.delete();
      aw_count  = 0;
      w_bursts  = 0;
      responses = 0;
      w_beat    = 0;
    end else begin
      if (aw_hs) begin
        aw_lens.push_back(int'(i_awlen));
        aw_count++;
      end
      if (w_hs) begin
        w_beat++;
        if (i_wlast) begin
          w_lens.push_back(w_beat);
          w_bursts++;
          w_beat = 0;
        end
      end
      if (b_hs) responses++;
    end
    cur_known = aw_count > w_bursts;
    cur_len = cur_known ? aw_lens[w_bursts] : 0;
    next_aw_done = aw_count < w_bursts;
    next_aw_wlen = next_aw_done ? w_lens[aw_count] : 0;
    next_aw_inprog = (aw_count == w_bursts) && (w_beat != 0);
    completed = (aw_count < w_bursts) ? aw_count : w_bursts;
  end

  // handshakes
  a_aw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_awvalid && !i_awready |=> i_awvalid)
  else fail("axi: awvalid dropped before awready");
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_awvalid && !i_awready |=>
      $stable({i_awaddr, i_awlen, i_awsize, i_awburst, i_awid, i_awcache, i_awprot}))
  else fail("axi: address payload changed before awready");
  a_w_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wvalid && !i_wready |=> i_wvalid)
  else fail("axi: wvalid dropped before wready");
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wvalid && !i_wready |=>
      $stable({i_wdata, i_wstrb, i_wlast}))
  else fail("axi: write payload changed before wready");
  a_b_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bvalid && !i_bready |=> i_bvalid)
  else fail("axi: bvalid dropped before bready");
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bvalid && !i_bready |=>
      $stable({i_bresp, i_bid}))
  else fail("axi: response payload changed before bready");

  // known values and the slave's burst type
  a_aw_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_awvalid |->
      !$isunknown({i_awaddr, i_awlen, i_awsize, i_awburst, i_awid, i_awcache, i_awprot}))
  else fail("axi: unknown address payload");
  a_w_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wvalid |->
      !$isunknown({i_wdata, i_wstrb, i_wlast}))
  else fail("axi: unknown write payload");
  a_aw_type :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_awvalid |->
      (i_awsize == BEAT_SIZE) && (i_awburst == BURST_INCR))
  else fail("axi: burst is not INCR with 16-byte beats");
  a_valid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n && reset_cycles != 0 |-> !i_awvalid && !i_wvalid)
  else fail("axi: valid raised during reset");

  // bursts
  a_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_hs |->
      ({1'b0, i_awaddr[11:4], 4'h0} + ({5'd0, i_awlen} + 13'd1) * 13'd16) <= 13'd4096)
  else fail("axi: burst crosses a 4 KiB boundary");
  a_wlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_hs && cur_known |->
      i_wlast == (w_beat == cur_len))
  else fail("axi: wlast not on beat awlen+1");
  a_wlast_early_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_hs && next_aw_done |->
      next_aw_wlen == int'(i_awlen) + 1)
  else fail("axi: wlast not on beat awlen+1");
  a_wlast_inprog :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_hs && !next_aw_done &&
      (next_aw_inprog || (!cur_known && w_hs)) |->
      ((w_hs && i_wlast) ? (w_beat + 1 == int'(i_awlen) + 1) :
      (w_beat + int'(w_hs) < int'(i_awlen) + 1)))
  else fail("axi: wlast not on beat awlen+1");
  a_resp_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bvalid |-> completed > responses)
  else fail("axi: response before the last write beat of its burst");

endmodule
