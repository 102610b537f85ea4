module apz_inner_sggroup
  import apz_pkg::*;
  import apz_inner_pkg::*;
(
    input  logic                            i_clk,
    input  tree_t    [GROUP_LANES-1:0][1:0] i_gamma,
    output sg_node_t                        o_level3
);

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

  // levels 1 to 3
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
            .i_a(i_gamma[class_word(p, 2*n)][s]),
            .i_b(i_gamma[class_word(p, 2*n+1)][s]),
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

      assign o_level3[s][p] = level3_r;
    end
  end

endmodule
