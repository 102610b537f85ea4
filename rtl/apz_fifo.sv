module apz_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_valid,
    output logic                       o_ready,
    input  logic [          WIDTH-1:0] i_data,
    output logic                       o_valid,
    input  logic                       i_ready,
    output logic [          WIDTH-1:0] o_data,
    output logic [$clog2(DEPTH+1)-1:0] o_count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  logic [WIDTH-1:0] entries_r  [DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] wr_ptr_nxt;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] rd_ptr_nxt;
  logic [CNT_W-1:0] count_r;
  logic [CNT_W-1:0] count_nxt;
  logic             push;
  logic             pop;

  assign o_ready = (count_r != CNT_W'(DEPTH));
  assign o_valid = (count_r != '0);
  assign o_data = entries_r[rd_ptr_r];
  assign o_count = count_r;
  assign push = i_valid && o_ready;
  assign pop = o_valid && i_ready;

  always_comb begin
    wr_ptr_nxt = wr_ptr_r;
    rd_ptr_nxt = rd_ptr_r;
    count_nxt  = count_r;
    if (push) wr_ptr_nxt = (wr_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_r + 1'b1;
    if (pop) rd_ptr_nxt = (rd_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_r + 1'b1;
    if (push && !pop) count_nxt = count_r + 1'b1;
    else if (pop && !push) count_nxt = count_r - 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r  <= count_nxt;
    end
  end

  // storage needs no reset, the count guards it
  always_ff @(posedge i_clk) begin
    if (push) entries_r[wr_ptr_r] <= i_data;
  end

`ifndef SYNTHESIS
  logic                   check_r;
  logic                   stall_r;
  logic                   push_r;
  logic                   pop_r;
  logic [      CNT_W-1:0] count_prev_r;
  logic [      WIDTH-1:0] head_prev_r;
  logic [CNT_W+PTR_W-1:0] rd_plus_count;
  logic [CNT_W+PTR_W-1:0] wr_expect;

  // previous-cycle flags, reset so that a one-cycle reset leaves no stale antecedent
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_r <= 1'b0;
      stall_r <= 1'b0;
      push_r  <= 1'b0;
      pop_r   <= 1'b0;
    end else begin
      check_r <= 1'b1;
      stall_r <= o_valid && !i_ready;
      push_r  <= push;
      pop_r   <= pop;
    end
    count_prev_r <= count_r;
    head_prev_r  <= o_data;
  end

  assign rd_plus_count = (CNT_W + PTR_W)'(rd_ptr_r) + (CNT_W + PTR_W)'(count_r);
  assign wr_expect = (rd_plus_count >= (CNT_W + PTR_W)'(DEPTH)) ? rd_plus_count - (CNT_W + PTR_W)'(DEPTH) :
      rd_plus_count;

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= CNT_W'(DEPTH))
  else $error("apz_fifo: count out of range");

  a_ptr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'(wr_ptr_r) < DEPTH) && (int'(rd_ptr_r) < DEPTH))
  else $error("apz_fifo: pointer out of range");

  a_ptr_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (CNT_W + PTR_W)'(wr_ptr_r) == wr_expect)
  else $error("apz_fifo: pointers and count disagree");

  a_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid == (count_r != '0)) && (o_ready == (count_r != CNT_W'(DEPTH))))
  else $error("apz_fifo: full or empty flag disagrees with the count");

  a_count_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !check_r || (count_r == count_prev_r + CNT_W'(push_r) - CNT_W'(pop_r)))
  else $error("apz_fifo: count not stepped by the handshakes");

  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !stall_r || (o_valid && (o_data == head_prev_r)))
  else $error("apz_fifo: head changed while stalled");
`endif

endmodule
