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

  sg_node_t [GROUPS-1:0] level3;

  // levels 1 to 3 per group
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    apz_inner_sggroup u_group (
        .i_clk   (i_clk),
        .i_gamma (i_gamma[g*GROUP_LANES+:GROUP_LANES]),
        .o_level3(level3[g])
    );
  end

  // levels 4 to 6
  apz_inner_sgjoin u_join (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_valid),
      .i_half  (i_half),
      .i_mode  (i_mode),
      .i_level3(level3),
      .o_valid (o_valid),
      .o_sg    (o_sg)
  );

endmodule
