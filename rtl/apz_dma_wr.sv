module apz_dma_wr
  import apz_pkg::*;
#(
    parameter int unsigned W_AHEAD = 4,
    parameter int unsigned OWED_W = 5,
    parameter int unsigned OWED_MAX = 8,
    parameter logic [3:0] AXI_ID = 4'd0,
    parameter logic [3:0] AXI_CACHE = 4'b0011,
    parameter logic [2:0] AXI_PROT = 3'b000
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_drain,
    input logic [OWED_W-1:0] i_owed,

    // burst commands in address order
    input  logic                                           i_cmd_valid,
    output logic                                           o_cmd_ready,
    input  logic    [                39:0]                 i_cmd_addr,
    input  logic    [                 3:0]                 i_cmd_len,
    input  logic                                           i_cmd_status,
    input  decbuf_t                                        i_cmd_buf,
    input  logic    [      DEC_ADDR_W-1:0]                 i_cmd_word,
    input  logic    [                15:0]                 i_cmd_last_strb,
    input  logic    [DMA_STATUS_BEATS-1:0][DEC_WORD_W-1:0] i_status_data,

    // decision buffer reads
    output logic                     o_dec_rd_valid,
    output decbuf_t                  o_dec_rd_buf,
    output logic    [DEC_ADDR_W-1:0] o_dec_rd_word,
    input  logic    [DEC_WORD_W-1:0] i_dec_rd_data,

    // axi4 address and data channels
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

    output logic o_aw_done,
    output logic o_wlast_done,
    output logic o_w_cleared,
    output logic o_drained
);

  localparam int unsigned CMD_DEPTH = 2;
  localparam int unsigned AW_CMD_W = 40 + DMA_LEN_W;
  localparam int unsigned FETCH_W = $bits(dma_fetch_t);
  localparam int unsigned DATA_DEPTH = DEC_RD_LAT + 4;
  localparam int unsigned DATA_CNT_W = $clog2(DATA_DEPTH + 1);
  localparam int unsigned DATA_W = DEC_WORD_W + DMA_BEAT_BYTES;
  localparam int unsigned WQ_CNT_W = $clog2(W_AHEAD + 1);

  // address and fetch queues
  logic                      aw_push_ready;
  logic                      fetch_push_ready;
  logic                      aw_head_valid;
  logic                      aw_head_pop;
  logic       [AW_CMD_W-1:0] aw_head;
  logic                      fetch_head_valid;
  logic                      fetch_head_pop;
  logic       [ FETCH_W-1:0] fetch_head_bits;
  dma_fetch_t                fetch_cmd;
  dma_fetch_t                fetch_head;

  assign o_cmd_ready = aw_push_ready && fetch_push_ready;
  assign fetch_cmd = '{
          len: i_cmd_len,
          status: i_cmd_status,
          buffer: i_cmd_buf,
          word: i_cmd_word,
          last_strb: i_cmd_last_strb
      };

  // the command queues need no count, o_cmd_ready gates both pushes
  /* verilator lint_off PINCONNECTEMPTY */
  apz_fifo #(
      .WIDTH(AW_CMD_W),
      .DEPTH(CMD_DEPTH)
  ) u_aw_cmd (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_cmd_valid && fetch_push_ready),
      .o_ready(aw_push_ready),
      .i_data ({i_cmd_addr, i_cmd_len}),
      .o_valid(aw_head_valid),
      .i_ready(aw_head_pop),
      .o_data (aw_head),
      .o_count()
  );

  apz_fifo #(
      .WIDTH(FETCH_W),
      .DEPTH(CMD_DEPTH)
  ) u_fetch_cmd (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_cmd_valid && aw_push_ready),
      .o_ready(fetch_push_ready),
      .i_data (fetch_cmd),
      .o_valid(fetch_head_valid),
      .i_ready(fetch_head_pop),
      .o_data (fetch_head_bits),
      .o_count()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  assign fetch_head = dma_fetch_t'(fetch_head_bits);

  // address channel
  logic                 awvalid_r;
  logic [         39:0] awaddr_r;
  logic [DMA_LEN_W-1:0] awlen_r;
  logic [ WQ_CNT_W-1:0] wq_count;
  logic                 aw_done;

  assign aw_done = awvalid_r && i_m_awready;

  // a new address is loaded only while awvalid is low, so the burst queue and the response count
  // seen here already include every accepted address
  assign aw_head_pop = aw_head_valid && !awvalid_r && !i_drain &&
      (wq_count < WQ_CNT_W'(W_AHEAD)) && (i_owed < OWED_W'(OWED_MAX));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) awvalid_r <= 1'b0;
    else if (aw_head_pop) awvalid_r <= 1'b1;
    else if (aw_done) awvalid_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (aw_head_pop) {awaddr_r, awlen_r} <= aw_head;
  end

  assign o_m_awvalid = awvalid_r;
  assign o_m_awaddr = awaddr_r;
  assign o_m_awlen = {4'd0, awlen_r};
  assign o_m_awsize = 3'($clog2(DMA_BEAT_BYTES));
  assign o_m_awburst = 2'b01;
  assign o_m_awid = AXI_ID;
  assign o_m_awcache = AXI_CACHE;
  assign o_m_awprot = AXI_PROT;
  assign o_aw_done = aw_done;

  // data fetch
  logic     [ DMA_LEN_W-1:0] fetch_beat_r;
  logic                      fetch_issue;
  logic                      fetch_last;
  dma_tag_t                  tag_r        [DEC_RD_LAT+1];
  dma_tag_t                  tag_in;
  logic     [DATA_CNT_W-1:0] inflight;
  logic     [DATA_CNT_W-1:0] data_count;
  logic                      rd_valid_r;
  decbuf_t                   rd_buf_r;
  logic     [DEC_ADDR_W-1:0] rd_word_r;

  always_comb begin
    inflight = '0;
    for (int k = 0; k <= DEC_RD_LAT; k++) begin
      inflight = inflight + DATA_CNT_W'(tag_r[k].valid);
    end
  end

  assign fetch_issue = fetch_head_valid && !i_drain &&
      ((data_count + inflight) < DATA_CNT_W'(DATA_DEPTH));
  assign fetch_last = (fetch_beat_r == fetch_head.len);
  assign fetch_head_pop = fetch_issue && fetch_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fetch_beat_r <= '0;
    else if (fetch_head_pop) fetch_beat_r <= '0;
    else if (fetch_issue) fetch_beat_r <= fetch_beat_r + 1'b1;
  end

  assign tag_in = '{
          valid: fetch_issue,
          status: fetch_head.status,
          status_idx: DMA_STATUS_IDX_W'(fetch_beat_r),
          strb: fetch_last ? fetch_head.last_strb : '1
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
      for (int k = 0; k <= DEC_RD_LAT; k++) tag_r[k] <= '0;
    end else begin
      rd_valid_r <= fetch_issue && !fetch_head.status;
      tag_r[0]   <= tag_in;
      for (int k = 1; k <= DEC_RD_LAT; k++) tag_r[k] <= tag_r[k-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_issue) begin
      rd_buf_r  <= fetch_head.buffer;
      rd_word_r <= fetch_head.word + DEC_ADDR_W'(fetch_beat_r);
    end
  end

  assign o_dec_rd_valid = rd_valid_r;
  assign o_dec_rd_buf   = rd_buf_r;
  assign o_dec_rd_word  = rd_word_r;

  // data queue
  dma_tag_t                  tag_out;
  logic     [DEC_WORD_W-1:0] beat_data;
  logic                      data_valid;
  logic                      data_pop;
  logic     [    DATA_W-1:0] data_head;
  logic                      data_push_ready;

  assign tag_out   = tag_r[DEC_RD_LAT];
  assign beat_data = tag_out.status ? i_status_data[tag_out.status_idx] : i_dec_rd_data;

  apz_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(DATA_DEPTH)
  ) u_data (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(tag_out.valid),
      .o_ready(data_push_ready),
      .i_data ({beat_data, tag_out.strb}),
      .o_valid(data_valid),
      .i_ready(data_pop),
      .o_data (data_head),
      .o_count(data_count)
  );

  // lengths of accepted bursts whose data is still owed
  logic                 wq_valid;
  logic                 wq_pop;
  logic [DMA_LEN_W-1:0] wq_len;

  // the address launch checks the count, so a push always finds room
  /* verilator lint_off PINCONNECTEMPTY */
  apz_fifo #(
      .WIDTH(DMA_LEN_W),
      .DEPTH(W_AHEAD)
  ) u_wq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(aw_done),
      .o_ready(),
      .i_data (awlen_r),
      .o_valid(wq_valid),
      .i_ready(wq_pop),
      .o_data (wq_len),
      .o_count(wq_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // data channel
  logic                      wvalid_r;
  logic [    DEC_WORD_W-1:0] wdata_r;
  logic [DMA_BEAT_BYTES-1:0] wstrb_r;
  logic                      wlast_r;
  logic [     DMA_LEN_W-1:0] w_beat_r;
  logic                      w_free;
  logic                      w_load;
  logic                      w_load_last;

  // an offered beat stays as it is, and beats loaded while draining carry no strobes and do not
  // wait for data
  assign w_free = !wvalid_r || i_m_wready;
  assign w_load = w_free && wq_valid && (i_drain || data_valid);
  assign w_load_last = (w_beat_r == wq_len);
  assign wq_pop = w_load && w_load_last;
  assign data_pop = w_load && !i_drain;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wvalid_r <= 1'b0;
      wlast_r  <= 1'b0;
      w_beat_r <= '0;
    end else begin
      if (w_load) wvalid_r <= 1'b1;
      else if (w_free) wvalid_r <= 1'b0;
      if (w_load) wlast_r <= w_load_last;
      if (wq_pop) w_beat_r <= '0;
      else if (w_load) w_beat_r <= w_beat_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_load) begin
      wdata_r <= i_drain ? '0 : data_head[DATA_W-1-:DEC_WORD_W];
      wstrb_r <= i_drain ? '0 : data_head[DMA_BEAT_BYTES-1:0];
    end
  end

  assign o_m_wvalid = wvalid_r;
  assign o_m_wdata = wdata_r;
  assign o_m_wstrb = wstrb_r;
  assign o_m_wlast = wlast_r;
  assign o_wlast_done = wvalid_r && i_m_wready && wlast_r;
  assign o_w_cleared = w_load && i_drain;
  assign o_drained = i_drain && !awvalid_r && !wq_valid && !wvalid_r;

`ifndef SYNTHESIS
  // the burst length check keeps a queue, which the prover cannot read
`ifndef FORMAL
  logic        [DMA_LEN_W-1:0] aw_len_queue [$];
  int unsigned                 w_beats_seen;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_len_queue.delete();
      w_beats_seen <= 0;
    end else begin
      if (aw_done) aw_len_queue.push_back(awlen_r);
      if (wvalid_r && i_m_wready) begin
        if (aw_len_queue.size() == 0) $error("apz_dma_wr: data beat without an accepted address");
        else if (wlast_r != (w_beats_seen == int'(aw_len_queue[0])))
          $error("apz_dma_wr: wlast not on the last beat of its burst");
        if (wlast_r) begin
          void'(aw_len_queue.pop_front());
          w_beats_seen <= 0;
        end else begin
          w_beats_seen <= w_beats_seen + 1;
        end
      end
    end
  end
`endif

  logic                      aw_stall_r;
  logic                      w_stall_r;
  logic [              39:0] awaddr_prev_r;
  logic [               7:0] awlen_prev_r;
  logic [    DEC_WORD_W-1:0] wdata_prev_r;
  logic [DMA_BEAT_BYTES-1:0] wstrb_prev_r;
  logic                      wlast_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_stall_r <= 1'b0;
      w_stall_r  <= 1'b0;
    end else begin
      aw_stall_r <= o_m_awvalid && !i_m_awready;
      w_stall_r  <= o_m_wvalid && !i_m_wready;
    end
    awaddr_prev_r <= o_m_awaddr;
    awlen_prev_r  <= o_m_awlen;
    wdata_prev_r  <= o_m_wdata;
    wstrb_prev_r  <= o_m_wstrb;
    wlast_prev_r  <= o_m_wlast;
  end

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !aw_stall_r || (o_m_awvalid && (o_m_awaddr == awaddr_prev_r) && (o_m_awlen == awlen_prev_r)))
  else $error("apz_dma_wr: address dropped or changed before acceptance");

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !w_stall_r || (o_m_wvalid && (o_m_wdata == wdata_prev_r) && (o_m_wstrb == wstrb_prev_r) &&
      (o_m_wlast == wlast_prev_r)))
  else $error("apz_dma_wr: data beat dropped or changed before acceptance");

  a_aw_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_m_awvalid ||
      (({2'b0, o_m_awaddr[11:0]} + {5'd0, o_m_awlen[3:0] + 5'd1, 4'd0}) <= 14'h1000))
  else $error("apz_dma_wr: burst crosses a 4 KiB boundary");

  a_aw_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_m_awvalid ||
      ((o_m_awaddr[3:0] == '0) && (o_m_awlen[7:DMA_LEN_W] == '0)))
  else $error("apz_dma_wr: unaligned or overlong burst");

  a_data_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !tag_out.valid || data_push_ready)
  else $error("apz_dma_wr: data queue overrun");

  a_wq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !aw_done || (wq_count < WQ_CNT_W'(W_AHEAD)))
  else $error("apz_dma_wr: burst queue overrun");
`endif

endmodule
