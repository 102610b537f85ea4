module apz_inner_exttree
  import apz_pkg::*;
  import apz_inner_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_valid,
    input  logic                        i_half,
    input  mode_e                       i_mode,
    input  tree_t [SLOT_LANES-1:0][1:0] i_gamma,
    input  sm_t   [  MAX_SEGS-1:0]      i_alpha,
    input  sm_t   [  MAX_SEGS-1:0]      i_beta,
    input  llr_t  [  IL_LANES-1:0]      i_prior,
    output logic                        o_valid,
    output llr_t  [  IL_LANES-1:0]      o_ext
);

  localparam int unsigned LAT = 9;
  localparam int unsigned PRIOR_LAT = LAT - 1;

  // tree outputs by [node][word bit][bit value]
  typedef tree_t [MAX_BITS-1:0][1:0] bits_t;

  logic [LAT-1:0] valid_r;
  logic [LAT-1:0] half_r;
  llr_t [PRIOR_LAT-1:0][IL_LANES-1:0] prior_r;
  tree_t [SLOT_LANES-1:0][1:0] value_r;
  tree_t [SLOT_LANES-1:0] pair_d;
  tree_t [SLOT_LANES-1:0] pair_r;
  bits_t [GROUPS-1:0] level3;
  bits_t [GROUPS-1:0] level4_r;
  bits_t [GROUPS-1:0] level5_r;
  bits_t [GROUPS-1:0] level6_r;
  tree_t [5:0][1:0] hold_r;
  tree_t hold_full_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      half_r  <= '0;
    end else begin
      valid_r <= {valid_r[LAT-2:0], i_valid};
      half_r  <= {half_r[LAT-2:0], i_half};
    end
  end

  always_ff @(posedge i_clk) begin
    prior_r <= {prior_r[PRIOR_LAT-2:0], i_prior};
  end

  // edge values alpha(s) + gamma + beta(next state), then both states of a word
  for (genvar l = 0; l < SLOT_LANES; l++) begin : g_lane
    sm_t  alpha;
    sm_t  beta;
    logic parity;

    always_comb begin
      alpha  = i_alpha[group_seg(i_mode, l/GROUP_LANES)];
      beta   = i_beta[group_seg(i_mode, l/GROUP_LANES)];
      parity = lane_parity(i_mode, i_half, 6'(l));
    end

    always_ff @(posedge i_clk) begin
      value_r[l][0] <= i_gamma[l][0] + (parity ? tree_t'(beta) : '0);
      value_r[l][1] <= i_gamma[l][1] + tree_t'(alpha) + (parity ? '0 : tree_t'(beta));
      pair_r[l] <= pair_d[l];
    end

    apz_maxstar #(
        .W(TREE_W)
    ) u_pair (
        .i_a(value_r[l][0]),
        .i_b(value_r[l][1]),
        .o_y(pair_d[l])
    );
  end

  // levels 1 to 3 in a group: word bits 0 and 1 need their own trees, bits 2 and 3
  // share the blocks of the full tree
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    tree_t [15:0] leaf;
    tree_t [1:0][3:0] bit0_l1;
    tree_t [1:0][3:0] bit0_l1_r;
    tree_t [7:0] full_l1;
    tree_t [7:0] full_l1_r;
    tree_t [1:0][1:0] bit0_l2;
    tree_t [1:0][1:0] bit0_l2_r;
    tree_t [1:0][1:0] bit1_l2;
    tree_t [1:0][1:0] bit1_l2_r;
    tree_t [3:0] full_l2;
    tree_t [3:0] full_l2_r;
    tree_t [3:0][1:0] bits_l3;
    tree_t [3:0][1:0] bits_l3_r;

    assign leaf = pair_r[g*GROUP_LANES+:GROUP_LANES];

    for (genvar b = 0; b < 2; b++) begin : g_value
      for (genvar n = 0; n < 4; n++) begin : g_bit0_l1
        apz_maxstar #(
            .W(TREE_W)
        ) u_maxstar (
            .i_a(leaf[4*n+b]),
            .i_b(leaf[4*n+2+b]),
            .o_y(bit0_l1[b][n])
        );
      end

      for (genvar n = 0; n < 2; n++) begin : g_l2
        apz_maxstar #(
            .W(TREE_W)
        ) u_bit0 (
            .i_a(bit0_l1_r[b][2*n]),
            .i_b(bit0_l1_r[b][2*n+1]),
            .o_y(bit0_l2[b][n])
        );

        apz_maxstar #(
            .W(TREE_W)
        ) u_bit1 (
            .i_a(full_l1_r[4*n+b]),
            .i_b(full_l1_r[4*n+2+b]),
            .o_y(bit1_l2[b][n])
        );
      end

      apz_maxstar #(
          .W(TREE_W)
      ) u_bit0_l3 (
          .i_a(bit0_l2_r[b][0]),
          .i_b(bit0_l2_r[b][1]),
          .o_y(bits_l3[0][b])
      );

      apz_maxstar #(
          .W(TREE_W)
      ) u_bit1_l3 (
          .i_a(bit1_l2_r[b][0]),
          .i_b(bit1_l2_r[b][1]),
          .o_y(bits_l3[1][b])
      );

      apz_maxstar #(
          .W(TREE_W)
      ) u_bit2_l3 (
          .i_a(full_l2_r[b]),
          .i_b(full_l2_r[2+b]),
          .o_y(bits_l3[2][b])
      );

      apz_maxstar #(
          .W(TREE_W)
      ) u_bit3_l3 (
          .i_a(full_l2_r[2*b]),
          .i_b(full_l2_r[2*b+1]),
          .o_y(bits_l3[3][b])
      );
    end

    for (genvar n = 0; n < 8; n++) begin : g_full_l1
      apz_maxstar #(
          .W(TREE_W)
      ) u_maxstar (
          .i_a(leaf[2*n]),
          .i_b(leaf[2*n+1]),
          .o_y(full_l1[n])
      );
    end

    for (genvar n = 0; n < 4; n++) begin : g_full_l2
      apz_maxstar #(
          .W(TREE_W)
      ) u_maxstar (
          .i_a(full_l1_r[2*n]),
          .i_b(full_l1_r[2*n+1]),
          .o_y(full_l2[n])
      );
    end

    always_ff @(posedge i_clk) begin
      bit0_l1_r <= bit0_l1;
      full_l1_r <= full_l1;
      bit0_l2_r <= bit0_l2;
      bit1_l2_r <= bit1_l2;
      full_l2_r <= full_l2;
      bits_l3_r <= bits_l3;
    end

    always_comb begin
      level3[g] = '0;
      for (int q = 0; q < 4; q++) level3[g][q] = bits_l3_r[q];
    end
  end

  // level 4 joins the two groups of a 32-slot segment, word bit 4 selects the group
  for (genvar i = 0; i < 2; i++) begin : g_l4
    bits_t joined;

    for (genvar q = 0; q < 4; q++) begin : g_bit
      for (genvar b = 0; b < 2; b++) begin : g_value
        apz_maxstar #(
            .W(TREE_W)
        ) u_maxstar (
            .i_a(level3[2*i][q][b]),
            .i_b(level3[2*i+1][q][b]),
            .o_y(joined[q][b])
        );
      end
    end

    for (genvar b = 0; b < 2; b++) begin : g_group_node
      apz_maxstar #(
          .W(TREE_W)
      ) u_maxstar (
          .i_a(level3[2*i+b][3][0]),
          .i_b(level3[2*i+b][3][1]),
          .o_y(joined[4][b])
      );
    end

    assign joined[MAX_BITS-1:5] = '0;

    always_ff @(posedge i_clk) begin
      level4_r[i]   <= (i_mode == MODE_M16) ? level3[i] : joined;
      level4_r[i+2] <= level3[i+2];
    end
  end

  // level 5 joins the two 32-slot halves of 64 slots, word bit 5 selects the half
  bits_t joined5;

  for (genvar q = 0; q < 5; q++) begin : g_l5
    for (genvar b = 0; b < 2; b++) begin : g_value
      apz_maxstar #(
          .W(TREE_W)
      ) u_maxstar (
          .i_a(level4_r[0][q][b]),
          .i_b(level4_r[1][q][b]),
          .o_y(joined5[q][b])
      );
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_l5_node
    apz_maxstar #(
        .W(TREE_W)
    ) u_maxstar (
        .i_a(level4_r[b][4][0]),
        .i_b(level4_r[b][4][1]),
        .o_y(joined5[5][b])
    );
  end

  assign joined5[MAX_BITS-1] = '0;

  always_ff @(posedge i_clk) begin
    level5_r[0]   <= (i_mode == MODE_M64 || i_mode == MODE_M128) ? joined5 : level4_r[0];
    level5_r[3:1] <= level4_r[3:1];
  end

  // level 6 joins the two halves of a 128-slot symbol from consecutive cycles
  bits_t joined6;
  tree_t full;

  for (genvar q = 0; q < 6; q++) begin : g_l6
    for (genvar b = 0; b < 2; b++) begin : g_value
      apz_maxstar #(
          .W(TREE_W)
      ) u_maxstar (
          .i_a(hold_r[q][b]),
          .i_b(level5_r[0][q][b]),
          .o_y(joined6[q][b])
      );
    end
  end

  apz_maxstar #(
      .W(TREE_W)
  ) u_full (
      .i_a(level5_r[0][5][0]),
      .i_b(level5_r[0][5][1]),
      .o_y(full)
  );

  assign joined6[6][0] = hold_full_r;
  assign joined6[6][1] = full;

  always_ff @(posedge i_clk) begin
    if (!half_r[6]) begin
      hold_r      <= level5_r[0][5:0];
      hold_full_r <= full;
    end
    level6_r[0]   <= (i_mode == MODE_M128) ? joined6 : level5_r[0];
    level6_r[3:1] <= level5_r[3:1];
  end

  // extrinsic = P(1) - P(0) - prior, saturated, on the extrinsic memory lanes
  for (genvar n = 0; n < IL_LANES; n++) begin : g_out
    tree_t one;
    tree_t zero;
    llr_t  prior;
    app_t  app;

    always_comb begin
      one   = level6_r[lane_seg(i_mode, n)][lane_word_bit(i_mode, n)][1];
      zero  = level6_r[lane_seg(i_mode, n)][lane_word_bit(i_mode, n)][0];
      prior = prior_r[PRIOR_LAT-1][n];
      app   = app_t'(one) - app_t'(zero) - app_t'(prior);
    end

    always_ff @(posedge i_clk) begin
      o_ext[n] <= lane_used(i_mode, n) ? sat_llr(app) : '0;
    end
  end

  assign o_valid = valid_r[LAT-1] && (i_mode != MODE_M128 || half_r[LAT-1]);

`ifndef SYNTHESIS
  // edge values keep headroom below the tree width
  for (genvar l = 0; l < SLOT_LANES; l++) begin : g_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[0] |-> (int'(value_r[l][0]) < 2 ** (TREE_W - 2)) &&
        (int'(value_r[l][1]) < 2 ** (TREE_W - 2)) &&
        (int'(value_r[l][0]) > -(2 ** (TREE_W - 2))) &&
        (int'(value_r[l][1]) > -(2 ** (TREE_W - 2))));
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_mode == MODE_M128 && !i_half |=> i_valid && i_half);
`endif

endmodule
