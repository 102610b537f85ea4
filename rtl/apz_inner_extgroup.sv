module apz_inner_extgroup
  import apz_pkg::*;
  import apz_inner_pkg::*;
#(
    parameter int unsigned GROUP = 0
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_valid,
    input  logic                             i_half,
    input  mode_e                            i_mode,
    input  tree_t     [GROUP_LANES-1:0][1:0] i_gamma,
    input  sm_t       [   MAX_SEGS-1:0]      i_alpha,
    input  sm_t       [   MAX_SEGS-1:0]      i_beta,
    output ext_bits_t                        o_level3
);

  tree_t [GROUP_LANES-1:0][1:0] value_r;
  tree_t [GROUP_LANES-1:0] pair_d;
  tree_t [GROUP_LANES-1:0] pair_r;

  // segment metrics of the group, the segment of every mode fixed at elaboration
  sm_t [MODE_COUNT-1:0] mode_alpha;
  sm_t [MODE_COUNT-1:0] mode_beta;
  sm_t alpha;
  sm_t beta;

  for (genvar mode = 0; mode < MODE_COUNT; mode++) begin : g_mode
    localparam mode_e MODE = mode_e'(mode);
    localparam int unsigned SEG = group_seg(MODE, GROUP) % MAX_SEGS;

    assign mode_alpha[mode] = i_alpha[SEG];
    assign mode_beta[mode]  = i_beta[SEG];
  end

  assign alpha = mode_alpha[i_mode];
  assign beta  = mode_beta[i_mode];

  // edge values alpha(s) + gamma + beta(next state), then both states of a word
  for (genvar l = 0; l < GROUP_LANES; l++) begin : g_lane
    logic parity;

    assign parity = lane_parity(i_mode, i_half, 6'(GROUP * GROUP_LANES + l));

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

  // levels 1 to 3: word bits 0 and 1 need their own trees, bits 2 and 3 share the blocks of
  // the full tree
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

  for (genvar b = 0; b < 2; b++) begin : g_value
    for (genvar n = 0; n < 4; n++) begin : g_bit0_l1
      apz_maxstar #(
          .W(TREE_W)
      ) u_maxstar (
          .i_a(pair_r[4*n+b]),
          .i_b(pair_r[4*n+2+b]),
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
        .i_a(pair_r[2*n]),
        .i_b(pair_r[2*n+1]),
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
    o_level3 = '0;
    for (int q = 0; q < 4; q++) o_level3[q] = bits_l3_r[q];
  end

`ifndef SYNTHESIS
  logic valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= 1'b0;
    else valid_r <= i_valid;
  end

  // edge values keep headroom below the tree width
  for (genvar l = 0; l < GROUP_LANES; l++) begin : g_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r |-> (int'(value_r[l][0]) < 2 ** (TREE_W - 2)) &&
        (int'(value_r[l][1]) < 2 ** (TREE_W - 2)) &&
        (int'(value_r[l][0]) > -(2 ** (TREE_W - 2))) &&
        (int'(value_r[l][1]) > -(2 ** (TREE_W - 2))));
  end
`endif

endmodule
