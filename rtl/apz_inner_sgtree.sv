module apz_inner_sgtree
  import apz_pkg::*;
  import apz_inner_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_valid,
    input  logic                             i_half,
    input  mode_e                            i_mode,
    input  tree_t [SLOT_LANES-1:0][1:0]      i_gamma,
    output logic                             o_valid,
    output tree_t [  MAX_SEGS-1:0][1:0][1:0] o_sg
);

  localparam int unsigned LEVELS = 6;

  // node values by [state][parity of the word bits below the node]
  typedef tree_t [1:0][1:0] node_t;

  logic  [LEVELS-1:0] valid_r;
  logic  [LEVELS-1:0] half_r;
  node_t [GROUPS-1:0] level3;
  node_t [GROUPS-1:0] level4_r;
  node_t [GROUPS-1:0] level5_r;
  node_t [GROUPS-1:0] level6_r;
  node_t              hold_r;

  // words of a group with a given parity, ascending
  function automatic int unsigned class_word(input int unsigned parity, input int unsigned index);
    int unsigned count;
    count = 0;
    for (int unsigned u = 0; u < GROUP_LANES; u++) begin
      if (($countones(u) % 2) == parity) begin
        if (count == index) return u;
        count++;
      end
    end
    return 0;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      half_r  <= '0;
    end else begin
      valid_r <= {valid_r[LEVELS-2:0], i_valid};
      half_r  <= {half_r[LEVELS-2:0], i_half};
    end
  end

  // levels 1 to 3 inside a group of 16 lanes
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    for (genvar s = 0; s < 2; s++) begin : g_state
      for (genvar p = 0; p < 2; p++) begin : g_parity
        tree_t [3:0] level1;
        tree_t [3:0] level1_r;
        tree_t [1:0] level2;
        tree_t [1:0] level2_r;
        tree_t       level3_d;
        tree_t       level3_r;

        for (genvar n = 0; n < 4; n++) begin : g_l1
          apz_maxstar #(
              .W(TREE_W)
          ) u_maxstar (
              .i_a(i_gamma[g*GROUP_LANES+class_word(p, 2*n)][s]),
              .i_b(i_gamma[g*GROUP_LANES+class_word(p, 2*n+1)][s]),
              .o_y(level1[n])
          );
        end

        for (genvar n = 0; n < 2; n++) begin : g_l2
          apz_maxstar #(
              .W(TREE_W)
          ) u_maxstar (
              .i_a(level1_r[2*n]),
              .i_b(level1_r[2*n+1]),
              .o_y(level2[n])
          );
        end

        apz_maxstar #(
            .W(TREE_W)
        ) u_l3 (
            .i_a(level2_r[0]),
            .i_b(level2_r[1]),
            .o_y(level3_d)
        );

        always_ff @(posedge i_clk) begin
          level1_r <= level1;
          level2_r <= level2;
          level3_r <= level3_d;
        end

        assign level3[g][s][p] = level3_r;
      end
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
            .i_a(level3[2*i][s][p]),
            .i_b(level3[2*i+1][s][1-p]),
            .o_y(joined)
        );

        always_ff @(posedge i_clk) begin
          level4_r[i][s][p]   <= (i_mode == MODE_M16) ? level3[i][s][p] : joined;
          level4_r[i+2][s][p] <= level3[i+2][s][p];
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
        if (!half_r[4]) hold_r[s][p] <= level5_r[0][s][p];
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
