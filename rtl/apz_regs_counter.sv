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
  logic             clear_q;
  logic [WIDTH-1:0] count_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_q <= 1'b0;
      count_q <= '0;
    end else begin
      clear_q <= i_clear;
      count_q <= count_r;
    end
  end

  a_saturate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (count_r == '1) && !i_clear |=> (count_r == '1));
  a_monotonic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !clear_q |-> (count_r >= count_q));
`endif

endmodule
