module apz_outer_engine
  import apz_pkg::*;
  import apz_outer_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // extrinsic memory data, in the cycle it returns
    input llr_t [1:0] i_rd_llr,
    input pos_t [1:0] i_rd_pos,

    // forward recursion, one cycle after the data
    input logic     i_al_valid,
    input logic     i_al_first,
    input logic     i_al_punct,
    input metric_t  i_alpha_init,
    input logic     i_ws_we,
    input ws_addr_t i_ws_waddr,

    // backward recursion, window store read one cycle ahead
    input logic     i_ws_re,
    input ws_addr_t i_ws_raddr,
    input logic     i_bt_valid,
    input logic     i_bt_first,
    input metric_t  i_beta_init,

    // boundary metrics
    output metric_t o_alpha,
    output metric_t o_beta,

    // extrinsics and decision
    output llr_t [1:0] o_wr_llr,
    output pos_t [1:0] o_wr_pos,
    output logic       o_dec
);

  localparam int unsigned WS_W = 2 * LLR_W + 2 * POS_W + $bits(metric_t);

  // level-1 pairs of the edge values and level-2 pairs of their results
  localparam int PAIR1_A[8] = '{1, 5, 0, 4, 1, 5, 0, 4};
  localparam int PAIR1_B[8] = '{2, 6, 3, 7, 3, 7, 2, 6};
  localparam int PAIR2_A[6] = '{0, 2, 0, 2, 4, 6};
  localparam int PAIR2_B[6] = '{1, 3, 3, 1, 5, 7};

  function automatic llr_t saturate_llr(input app_t value);
    if (value > app_t'(LLR_MAX)) return llr_t'(LLR_MAX);
    if (value < app_t'(-LLR_MAX)) return llr_t'(-LLR_MAX);
    return llr_t'(value);
  endfunction

  function automatic vm_t widen(input sm_t value);
    return vm_t'(value);
  endfunction

  // input stage
  llr_t [1:0] in_llr_r;
  pos_t [1:0] in_pos_r;
  llr_t [1:0] al_prior;

  always_ff @(posedge i_clk) begin
    in_llr_r <= i_rd_llr;
    in_pos_r <= i_rd_pos;
  end

  assign al_prior[0] = i_al_punct ? '0 : in_llr_r[0];
  assign al_prior[1] = in_llr_r[1];

  // forward recursion
  metric_t alpha_in;

  apz_outer_recursion #(
      .FORWARD(1'b1)
  ) u_alpha (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (i_al_valid),
      .i_first    (i_al_first),
      .i_init     (i_alpha_init),
      .i_branch   (branch_of(al_prior[0], al_prior[1])),
      .o_metric_in(alpha_in),
      .o_metric   (o_alpha)
  );

  // window store
  llr_t    [1:0] ws_prior_r;
  pos_t    [1:0] ws_pos_r;
  llr_t    [1:0] bt_prior;
  pos_t    [1:0] bt_pos;
  metric_t       bt_alpha;

  always_ff @(posedge i_clk) begin
    ws_prior_r <= al_prior;
    ws_pos_r   <= in_pos_r;
  end

  apz_ram_1r1w #(
      .WIDTH(WS_W),
      .DEPTH(WS_DEPTH)
  ) u_window_store (
      .i_clk  (i_clk),
      .i_re   (i_rst_n && i_ws_re),
      .i_raddr(i_ws_raddr),
      .o_rdata({bt_prior, bt_pos, bt_alpha}),
      .i_we   (i_rst_n && i_ws_we),
      .i_waddr(i_ws_waddr),
      .i_wdata({ws_prior_r, ws_pos_r, alpha_in}),
      .i_wmask({WS_W{1'b1}})
  );

  // backward recursion
  metric_t beta_in;

  apz_outer_recursion #(
      .FORWARD(1'b0)
  ) u_beta (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (i_bt_valid),
      .i_first    (i_bt_first),
      .i_init     (i_beta_init),
      .i_branch   (branch_of(bt_prior[0], bt_prior[1])),
      .o_metric_in(beta_in),
      .o_metric   (o_beta)
  );

  // edge values
  metric_t       step_alpha_r;
  llr_t    [1:0] step_prior_r;
  pos_t    [1:0] step_pos_r;
  vm_t           prior0;
  vm_t           prior1;
  vm_t           prior_sum;
  vm_t           edge_value   [8];

  always_ff @(posedge i_clk) begin
    step_alpha_r <= bt_alpha;
    step_prior_r <= bt_prior;
    step_pos_r   <= bt_pos;
  end

  assign prior0 = vm_t'(step_prior_r[0]);
  assign prior1 = vm_t'(step_prior_r[1]);
  assign prior_sum = prior0 + prior1;

  always_comb begin
    edge_value[0] = '0;
    edge_value[1] = prior_sum + widen(beta_in[2]);
    edge_value[2] = widen(step_alpha_r[1]) + prior_sum;
    edge_value[3] = widen(step_alpha_r[1]) + widen(beta_in[2]);
    edge_value[4] = widen(step_alpha_r[2]) + prior1 + widen(beta_in[1]);
    edge_value[5] = widen(step_alpha_r[2]) + prior0 + widen(beta_in[3]);
    edge_value[6] = widen(step_alpha_r[3]) + prior0 + widen(beta_in[1]);
    edge_value[7] = widen(step_alpha_r[3]) + prior1 + widen(beta_in[3]);
  end

  vm_t        edge_r       [8];
  llr_t [1:0] edge_prior_r;
  pos_t [1:0] edge_pos_r;

  always_ff @(posedge i_clk) begin
    edge_r       <= edge_value;
    edge_prior_r <= step_prior_r;
    edge_pos_r   <= step_pos_r;
  end

  // maxstar tree, level 1
  vm_t        level1         [8];
  vm_t        level1_r       [8];
  llr_t [1:0] level1_prior_r;
  pos_t [1:0] level1_pos_r;

  for (genvar i = 0; i < 8; i++) begin : g_level1
    apz_maxstar #(
        .W(V_W)
    ) u_maxstar (
        .i_a(edge_r[PAIR1_A[i]]),
        .i_b(edge_r[PAIR1_B[i]]),
        .o_y(level1[i])
    );
  end

  always_ff @(posedge i_clk) begin
    level1_r       <= level1;
    level1_prior_r <= edge_prior_r;
    level1_pos_r   <= edge_pos_r;
  end

  // maxstar tree, level 2
  vm_t        level2         [6];
  vm_t        level2_r       [6];
  llr_t [1:0] level2_prior_r;
  pos_t [1:0] level2_pos_r;

  for (genvar i = 0; i < 6; i++) begin : g_level2
    apz_maxstar #(
        .W(V_W)
    ) u_maxstar (
        .i_a(level1_r[PAIR2_A[i]]),
        .i_b(level1_r[PAIR2_B[i]]),
        .o_y(level2[i])
    );
  end

  always_ff @(posedge i_clk) begin
    level2_r       <= level2;
    level2_prior_r <= level1_prior_r;
    level2_pos_r   <= level1_pos_r;
  end

  // extrinsics and decision
  app_t app_c0;
  app_t app_c1;
  app_t app_u;

  assign app_c0 = app_t'(level2_r[0]) - app_t'(level2_r[1]) - app_t'(level2_prior_r[0]);
  assign app_c1 = app_t'(level2_r[2]) - app_t'(level2_r[3]) - app_t'(level2_prior_r[1]);
  assign app_u  = app_t'(level2_r[4]) - app_t'(level2_r[5]);

  logic dec_r;
  llr_t [1:0] wr_llr_r;
  pos_t [1:0] wr_pos_r;

  always_ff @(posedge i_clk) begin
    wr_llr_r[0] <= saturate_llr(app_c0);
    wr_llr_r[1] <= saturate_llr(app_c1);
    wr_pos_r    <= level2_pos_r;
    dec_r       <= app_u > 0;
  end

  assign o_dec = dec_r;
  assign o_wr_llr = wr_llr_r;
  assign o_wr_pos = wr_pos_r;

`ifndef SYNTHESIS
  function automatic int ref_tree_node(input int a, input int b);
    int d;
    d = (a > b) ? a - b : b - a;
    return ((a > b) ? a : b) + int'(maxstar_lut(d));
  endfunction

  // no wrap in the trees
  for (genvar i = 0; i < 8; i++) begin : g_level1_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(level1[i]) == ref_tree_node(
        int'(edge_r[PAIR1_A[i]]), int'(edge_r[PAIR1_B[i]])
    ))
    else $error("outer tree level 1 node %0d wrapped", i);
  end

  for (genvar i = 0; i < 6; i++) begin : g_level2_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(level2[i]) == ref_tree_node(
        int'(level1_r[PAIR2_A[i]]), int'(level1_r[PAIR2_B[i]])
    ))
    else $error("outer tree level 2 node %0d wrapped", i);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   int'(app_c0) == int'(level2_r[0]) - int'(level2_r[1]) -
                   int'(level2_prior_r[0]) &&
                   int'(app_c1) == int'(level2_r[2]) - int'(level2_r[3]) - int'(level2_prior_r[1]))
  else $error("outer extrinsic difference wrapped");
`endif

endmodule
