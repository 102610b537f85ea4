module apz_outer_recursion
  import apz_pkg::*;
  import apz_outer_pkg::*;
#(
    parameter bit FORWARD = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // step request, taken in the next cycle
    input  logic    i_valid,
    input  logic    i_first,
    input  metric_t i_init,
    input  branch_t i_branch,

    // metric entering the step in progress, and after the last step
    output metric_t o_metric_in,
    output metric_t o_metric
);

  logic    valid_r;
  logic    first_r;
  metric_t init_r;
  branch_t branch_r;
  metric_t metric_r;
  metric_t metric_in;
  metric_t metric_nxt;

  // request stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      first_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
      first_r <= i_first;
    end
  end

  always_ff @(posedge i_clk) begin
    init_r   <= i_init;
    branch_r <= i_branch;
  end

  // one step a cycle
  assign metric_in = first_r ? init_r : metric_r;

  apz_outer_acs #(
      .FORWARD(FORWARD)
  ) u_acs (
      .i_metric(metric_in),
      .i_branch(branch_r),
      .o_metric(metric_nxt)
  );

  always_ff @(posedge i_clk) begin
    if (valid_r) metric_r <= metric_nxt;
  end

  assign o_metric_in = metric_in;
  assign o_metric    = metric_r;

`ifndef SYNTHESIS
  // reference step on plain integers
  function automatic int ref_maxstar(input int a, input int b);
    int d;
    d = (a > b) ? a - b : b - a;
    return ((a > b) ? a : b) + int'(maxstar_lut(d));
  endfunction

  function automatic int ref_sat(input int value);
    if (value > SAT) return SAT;
    if (value < -SAT) return -SAT;
    return value;
  endfunction

  function automatic int ref_step(input metric_t metric, input int l0, input int l1,
                                  input logic [1:0] n);
    int m[4];
    int g[4][2];
    int result[4];
    m[0] = 0;
    for (int s = 1; s < 4; s++) m[s] = int'($signed(metric[s]));
    for (int s = 0; s < 4; s++) begin
      for (int u = 0; u < 2; u++) begin
        g[s][u] = ((u ^ (s & 1)) != 0 ? l0 : 0) + ((u ^ (s >> 1) ^ (s & 1)) != 0 ? l1 : 0);
      end
    end
    for (int k = 0; k < 4; k++) begin
      if (FORWARD) begin
        result[k] = ref_maxstar(m[2*(k%2)] + g[2*(k%2)][k/2], m[2*(k%2)+1] + g[2*(k%2)+1][k/2]);
      end else begin
        result[k] = ref_maxstar(g[k][0] + m[k/2], g[k][1] + m[2+k/2]);
      end
    end
    return ref_sat(result[n] - result[0]);
  endfunction

  // metrics never wrap: every step equals the unbounded integer step
  for (genvar n = 1; n < 4; n++) begin : g_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r |-> int'($signed(
        metric_nxt[n]
    )) == ref_step(
        metric_in, int'(branch_r.prior0), int'(branch_r.prior1), 2'(n)
    ))
    else $error("outer recursion step differs from the integer step on state %0d", n);
  end

  for (genvar s = 1; s < 4; s++) begin : g_range
    assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r |-> int'($signed(
        metric_in[s]
    )) >= -SAT)
    else $error("outer metric entering a step is below -SAT on state %0d", s);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) first_r |-> valid_r)
  else $error("outer recursion initialised without a step");
`endif

endmodule
