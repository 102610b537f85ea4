module apz_siso_env (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_started,

    // pass control of both sisos
    input logic i_in_start,
    input logic i_in_busy,
    input logic i_in_done,
    input logic i_out_start,
    input logic i_out_busy,
    input logic i_out_done,

    // previous-cycle pass control, for the induction invariants
    output logic o_in_busy_q,
    output logic o_in_done_q,
    output logic o_out_busy_q,
    output logic o_in_start_q,
    output logic o_out_start_q
);

  logic in_busy_q;
  logic out_busy_q;
  logic in_done_q;
  logic in_start_q;
  logic out_start_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_busy_q   <= 1'b0;
      out_busy_q  <= 1'b0;
      in_done_q   <= 1'b0;
      in_start_q  <= 1'b0;
      out_start_q <= 1'b0;
    end else begin
      in_busy_q   <= i_in_busy;
      out_busy_q  <= i_out_busy;
      in_done_q   <= i_in_done;
      in_start_q  <= i_in_start;
      out_start_q <= i_out_start;
    end
  end

  assign o_in_busy_q   = in_busy_q;
  assign o_in_done_q   = in_done_q;
  assign o_out_busy_q  = out_busy_q;
  assign o_in_start_q  = in_start_q;
  assign o_out_start_q = out_start_q;

  // busy from the cycle after the start. The outer siso's done comes in the first cycle with busy
  // low, the inner siso's in its last busy cycle, as their pass controllers drive them.
  always_comb begin
    if (i_rst_n && i_started) begin
      if (i_in_done) assume (in_busy_q && i_in_busy);
      if (in_done_q) assume (!i_in_busy);
      if (in_busy_q && !i_in_busy) assume (in_done_q);
      assume (i_out_done == (out_busy_q && !i_out_busy));
      if (in_start_q) assume (i_in_busy);
      if (out_start_q) assume (i_out_busy);
      if (i_in_busy && !in_busy_q) assume (in_start_q);
      if (i_out_busy && !out_busy_q) assume (out_start_q);
    end
  end

endmodule
