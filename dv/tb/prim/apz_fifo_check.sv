module apz_fifo_check #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_valid,
    input logic                       o_ready,
    input logic [          WIDTH-1:0] i_data,
    input logic                       o_valid,
    input logic                       i_ready,
    input logic [          WIDTH-1:0] o_data,
    input logic [$clog2(DEPTH+1)-1:0] o_count
);

  // the scoreboard holds more entries than the fifo, so that an overfilled fifo is still seen
  localparam int unsigned SLOTS = 2 * DEPTH + 2;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned SIZE_W = $clog2(SLOTS + 1);

  logic [ WIDTH-1:0] pushed_r[SLOTS];
  logic [SLOT_W-1:0] head_r;
  logic [SLOT_W-1:0] tail_r;
  logic [SIZE_W-1:0] size_r;
  logic              push;
  logic              pop;
  logic              room;

  assign push = i_valid && o_ready;
  assign pop  = o_valid && i_ready;
  assign room = (size_r != SIZE_W'(SLOTS));

  function automatic logic [SLOT_W-1:0] next_slot(input logic [SLOT_W-1:0] slot);
    return (slot == SLOT_W'(SLOTS - 1)) ? '0 : slot + 1'b1;
  endfunction

  // every pushed entry in push order, removed at its pop
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      tail_r <= '0;
      size_r <= '0;
    end else begin
      if (push && room) begin
        pushed_r[tail_r] <= i_data;
        tail_r <= next_slot(tail_r);
      end
      if (pop && size_r != '0) head_r <= next_slot(head_r);
      size_r <= size_r + SIZE_W'(push && room) - SIZE_W'(pop && size_r != '0);
    end
  end

  // the head is the oldest entry not yet popped, with the data it was pushed with
  a_order_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_valid || ((size_r != '0) && (o_data == pushed_r[head_r])))
  else $error("apz_fifo: head is not the oldest entry pushed and not popped");

  // every pushed entry is held until its pop, once
  a_order_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) SIZE_W'(o_count) == size_r)
  else $error("apz_fifo: entry lost or duplicated");

endmodule

bind apz_fifo apz_fifo_check #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_order_check (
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
