module apz_fifo_formal #(
    parameter int unsigned WIDTH = 4,
    parameter int unsigned DEPTH = 4
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_valid,
    input logic [WIDTH-1:0] i_data,
    input logic             i_ready,
    input logic             i_tag_a,
    input logic             i_tag_b
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  logic             o_ready;
  logic             o_valid;
  logic [WIDTH-1:0] o_data;
  logic [CNT_W-1:0] o_count;

  apz_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .o_ready(o_ready),
      .i_data (i_data),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_data),
      .o_count(o_count)
  );

  // reset in the first cycle
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // two tracked entries, a pushed before b, each followed to the head by the entries ahead of it
  logic             push;
  logic             pop;
  logic             a_in_r;
  logic             a_done_r;
  logic [CNT_W-1:0] a_ahead_r;
  logic [WIDTH-1:0] a_data_r;
  logic             b_in_r;
  logic             b_done_r;
  logic [CNT_W-1:0] b_ahead_r;
  logic [WIDTH-1:0] b_data_r;
  logic             tag_a;
  logic             tag_b;
  logic [CNT_W-1:0] ahead_new;

  assign push = i_valid && o_ready;
  assign pop = o_valid && i_ready;
  assign tag_a = push && i_tag_a && !a_in_r && !a_done_r;
  assign tag_b = push && i_tag_b && !tag_a && (a_in_r || a_done_r) && !b_in_r && !b_done_r;
  assign ahead_new = o_count - CNT_W'(pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_in_r   <= 1'b0;
      a_done_r <= 1'b0;
      b_in_r   <= 1'b0;
      b_done_r <= 1'b0;
    end else begin
      if (tag_a) begin
        a_in_r    <= 1'b1;
        a_ahead_r <= ahead_new;
        a_data_r  <= i_data;
      end else if (a_in_r && pop) begin
        if (a_ahead_r == '0) begin
          a_in_r   <= 1'b0;
          a_done_r <= 1'b1;
        end else begin
          a_ahead_r <= a_ahead_r - 1'b1;
        end
      end
      if (tag_b) begin
        b_in_r    <= 1'b1;
        b_ahead_r <= ahead_new;
        b_data_r  <= i_data;
      end else if (b_in_r && pop) begin
        if (b_ahead_r == '0) begin
          b_in_r   <= 1'b0;
          b_done_r <= 1'b1;
        end else begin
          b_ahead_r <= b_ahead_r - 1'b1;
        end
      end
    end
  end

  // storage slot of a tracked entry, read through the hierarchy for the induction step
  function automatic logic [PTR_W-1:0] slot_of(input logic [PTR_W-1:0] rd,
                                               input logic [CNT_W-1:0] ahead);
    logic [CNT_W+PTR_W-1:0] sum;
    sum = (CNT_W + PTR_W)'(rd) + (CNT_W + PTR_W)'(ahead);
    if (sum >= (CNT_W + PTR_W)'(DEPTH)) sum = sum - (CNT_W + PTR_W)'(DEPTH);
    return PTR_W'(sum);
  endfunction

  logic [WIDTH-1:0] a_stored;
  logic [WIDTH-1:0] b_stored;

  assign a_stored = u_fifo.entries_r[slot_of(u_fifo.rd_ptr_r, a_ahead_r)];
  assign b_stored = u_fifo.entries_r[slot_of(u_fifo.rd_ptr_r, b_ahead_r)];

  always_comb begin
    if (i_rst_n && started_r) begin
      // each tracked entry reaches the head with its own data, once
      if (a_in_r && a_ahead_r == '0) f_a_head : assert (o_valid && o_data == a_data_r);
      if (b_in_r && b_ahead_r == '0) f_b_head : assert (o_valid && o_data == b_data_r);
      // b leaves after a
      if (b_in_r || b_done_r) f_order : assert (a_done_r || (a_in_r && a_ahead_r < b_ahead_r));
      if (b_done_r) f_order_done : assert (a_done_r && !a_in_r);
      // entries ahead of a tracked one are still held
      if (a_in_r) f_a_held : assert (a_ahead_r < o_count && a_stored == a_data_r);
      if (b_in_r) f_b_held : assert (b_ahead_r < o_count && b_stored == b_data_r);
      f_a_once : assert (!(a_in_r && a_done_r));
      f_b_once : assert (!(b_in_r && b_done_r));
    end
  end

endmodule
