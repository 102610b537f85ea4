module apz_regs_counter #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_event,
    input  logic             i_clear,
    output logic [WIDTH-1:0] o_count
);

  logic [WIDTH-1:0] count_r;

  // a clear keeps the event of its own cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else if (i_clear) begin
      count_r <= WIDTH'(i_event);
    end else if (i_event && (count_r != '1)) begin
      count_r <= count_r + WIDTH'(1);
    end
  end

  assign o_count = count_r;

`ifndef SYNTHESIS
  logic             clear_prev_r;
  logic [WIDTH-1:0] count_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_prev_r <= 1'b0;
      count_prev_r <= '0;
    end else begin
      clear_prev_r <= i_clear;
      count_prev_r <= count_r;
    end
  end

  a_saturate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (count_r == '1) && !i_clear |=> (count_r == '1));
  a_monotonic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !clear_prev_r |-> (count_r >= count_prev_r));
`endif

endmodule
