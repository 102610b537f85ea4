module apz_inner_sgjoin
  import apz_pkg::*;
  import apz_inner_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_valid,
    input  logic                              i_half,
    input  mode_e                             i_mode,
    input  sg_node_t [  GROUPS-1:0]           i_level3,
    output logic                              o_valid,
    output tree_t    [MAX_SEGS-1:0][1:0][1:0] o_sg
);

  // latency from the tree inputs, of which the groups take SG_GROUP_LAT
  localparam int unsigned LEVELS = SG_GROUP_LAT + 3;

  logic     [LEVELS-1:0] valid_r;
  logic     [LEVELS-1:0] half_r;
  sg_node_t [GROUPS-1:0] level4_r;
  sg_node_t [GROUPS-1:0] level5_r;
  sg_node_t [GROUPS-1:0] level6_r;
  sg_node_t              hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      half_r  <= '0;
    end else begin
      valid_r <= {valid_r[LEVELS-2:0], i_valid};
      half_r  <= {half_r[LEVELS-2:0], i_half};
    end
  end

  // level 4 joins the two groups of a 32-slot segment, level 5 the two halves of 64 slots
  for (genvar i = 0; i < 2; i++) begin : g_l4
    for (genvar s = 0; s < 2; s++) begin : g_state
      for (genvar p = 0; p < 2; p++) begin : g_parity
        tree_t joined;

        apz_maxstar #(
            .W(TREE_W)
        ) u_maxstar (
            .i_a(i_level3[2*i][s][p]),
            .i_b(i_level3[2*i+1][s][1-p]),
            .o_y(joined)
        );

        always_ff @(posedge i_clk) begin
          level4_r[i][s][p]   <= (i_mode == MODE_M16) ? i_level3[i][s][p] : joined;
          level4_r[i+2][s][p] <= i_level3[i+2][s][p];
        end
      end
    end
  end

  for (genvar s = 0; s < 2; s++) begin : g_l5
    for (genvar p = 0; p < 2; p++) begin : g_parity
      tree_t joined;
      tree_t halves;

      apz_maxstar #(
          .W(TREE_W)
      ) u_maxstar (
          .i_a(level4_r[0][s][p]),
          .i_b(level4_r[1][s][1-p]),
          .o_y(joined)
      );

      // at M = 128 the upper half of the words flips the parity
      apz_maxstar #(
          .W(TREE_W)
      ) u_halves (
          .i_a(hold_r[s][p]),
          .i_b(level5_r[0][s][1-p]),
          .o_y(halves)
      );

      always_ff @(posedge i_clk) begin
        level5_r[0][s][p] <= (i_mode == MODE_M64 || i_mode == MODE_M128) ? joined :
            level4_r[0][s][p];
        level6_r[0][s][p] <= (i_mode == MODE_M128) ? halves : level5_r[0][s][p];
        if (!half_r[LEVELS-2]) hold_r[s][p] <= level5_r[0][s][p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    level5_r[3:1] <= level4_r[3:1];
    level6_r[3:1] <= level5_r[3:1];
  end

  // a 128-slot symbol is complete on its second half
  assign o_valid = valid_r[LEVELS-1] && (i_mode != MODE_M128 || half_r[LEVELS-1]);

  for (genvar t = 0; t < MAX_SEGS; t++) begin : g_out
    for (genvar s = 0; s < 2; s++) begin : g_state
      for (genvar n = 0; n < 2; n++) begin : g_next
        assign o_sg[t][s][n] = level6_r[t][s][s^n];
      end
    end
  end

`ifndef SYNTHESIS
  // halves of a 128-slot symbol arrive on consecutive cycles
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_mode == MODE_M128 && i_half |-> valid_r[0] && !half_r[0]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_mode == MODE_M128 && !i_half |=> i_valid && i_half);
`endif

endmodule
