module apz_inner_rec
  import apz_pkg::*;
  import apz_inner_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  logic     i_step,
    input  logic     i_load,
    input  sm_t      i_init,
    input  rec_par_t i_par,
    output sm_t      o_cur,
    output sm_t      o_metric
);

  sm_t  metric_r;
  sm_t  cur;
  arg_t x1;
  arg_t x0;
  sum_t sum;

  // one step per cycle, d' = sat(ofs + F(d + arg1) - F(d + arg0))
  always_comb begin
    cur = i_load ? i_init : metric_r;
    x1  = arg_t'(cur) + i_par.arg1;
    x0  = arg_t'(cur) + i_par.arg0;
    sum = i_par.ofs + loop_f(x1) - loop_f(x0);
  end

  always_ff @(posedge i_clk) begin
    if (i_step) metric_r <= sat_sm(sum);
  end

  assign o_cur    = cur;
  assign o_metric = metric_r;

`ifndef SYNTHESIS
  // the clamped parameters keep every intermediate inside its width
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_step |-> (i_par.arg1 <= arg_t'(ARG_LIM)) && (i_par.arg1 >= -arg_t'(ARG_LIM)) &&
      (i_par.arg0 <= arg_t'(ARG_LIM)) && (i_par.arg0 >= -arg_t'(ARG_LIM)) &&
      (i_par.ofs <= sum_t'(OFS_LIM)) && (i_par.ofs >= -sum_t'(OFS_LIM)));

  // the metric never wraps: it stays in the symmetric range, reached only by saturation
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_step |-> (cur <= sm_t'(SM_MAX)) && (cur >= -sm_t'(SM_MAX)));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_step |-> (int'(sum) == int'(i_par.ofs) + int'(loop_f(
      x1
  )) - int'(loop_f(
      x0
  ))) && (int'(x1) == int'(cur) + int'(i_par.arg1)) && (int'(x0) == int'(cur) + int'(i_par.arg0)));
`endif

endmodule
