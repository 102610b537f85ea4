module apz_inner_prep
  import apz_pkg::*;
  import apz_inner_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_valid,
    input  tree_t    [MAX_SEGS-1:0][1:0][1:0] i_sg,
    output logic                              o_valid,
    output rec_par_t [MAX_SEGS-1:0]           o_alpha_par,
    output rec_par_t [MAX_SEGS-1:0]           o_beta_par
);

  localparam int unsigned LAT = 3;
  localparam int unsigned OFS_W = DIFF_W + 2;

  typedef logic signed [OFS_W-1:0] ofs_t;

  logic [LAT-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[LAT-2:0], i_valid};
  end

  assign o_valid = valid_r[LAT-1];

  function automatic arg_t clamp_arg(input diff_t x);
    if (x > diff_t'(ARG_LIM)) return arg_t'(ARG_LIM);
    if (x < -diff_t'(ARG_LIM)) return arg_t'(-ARG_LIM);
    return arg_t'(x);
  endfunction

  function automatic diff_t excess(input diff_t x);
    return (x > diff_t'(ARG_LIM)) ? x - diff_t'(ARG_LIM) : '0;
  endfunction

  function automatic sum_t clamp_ofs(input ofs_t x);
    if (x > ofs_t'(OFS_LIM)) return sum_t'(OFS_LIM);
    if (x < -ofs_t'(OFS_LIM)) return sum_t'(-OFS_LIM);
    return sum_t'(x);
  endfunction

  rec_par_t [MAX_SEGS-1:0] alpha_par_r;
  rec_par_t [MAX_SEGS-1:0] beta_par_r;

  // an argument past ARG_LIM moves its excess into the offset, which is exact because
  // F(x) = x above 21 and 0 below -21 for every metric in range
  for (genvar t = 0; t < MAX_SEGS; t++) begin : g_seg
    diff_t [3:0] diff_r;
    diff_t [3:0] excess_r;
    arg_t  [3:0] arg_r;
    diff_t [1:0] raw_r;

    always_ff @(posedge i_clk) begin
      diff_r[0] <= diff_t'(i_sg[t][0][1]) - diff_t'(i_sg[t][0][0]);
      diff_r[1] <= diff_t'(i_sg[t][1][0]) - diff_t'(i_sg[t][0][0]);
      diff_r[2] <= diff_t'(i_sg[t][1][1]) - diff_t'(i_sg[t][0][1]);
      diff_r[3] <= diff_t'(i_sg[t][1][1]) - diff_t'(i_sg[t][1][0]);

      for (int n = 0; n < 4; n++) begin
        arg_r[n]    <= clamp_arg(diff_r[n]);
        excess_r[n] <= excess(diff_r[n]);
      end
      raw_r <= diff_r[1:0];

      // alpha: sg01 - sg00 + F(d + sg11 - sg01) - F(d + sg10 - sg00)
      alpha_par_r[t].ofs <= clamp_ofs(ofs_t'(raw_r[0]) + ofs_t'(excess_r[2]) - ofs_t'(excess_r[1]));
      alpha_par_r[t].arg1 <= arg_r[2];
      alpha_par_r[t].arg0 <= arg_r[1];

      // beta: sg10 - sg00 + F(d + sg11 - sg10) - F(d + sg01 - sg00)
      beta_par_r[t].ofs <= clamp_ofs(ofs_t'(raw_r[1]) + ofs_t'(excess_r[3]) - ofs_t'(excess_r[0]));
      beta_par_r[t].arg1 <= arg_r[3];
      beta_par_r[t].arg0 <= arg_r[0];
    end
  end

  assign o_alpha_par = alpha_par_r;
  assign o_beta_par  = beta_par_r;

`ifndef SYNTHESIS
  // super gammas stay well inside the tree width, so the differences never wrap
  localparam int SG_LIM = 2 ** (TREE_W - 2);

  for (genvar t = 0; t < MAX_SEGS; t++) begin : g_check
    for (genvar n = 0; n < 4; n++) begin : g_sg
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_valid |-> (int'(i_sg[t][n/2][n%2]) < SG_LIM) && (int'(i_sg[t][n/2][n%2]) > -SG_LIM));
    end
  end
`endif

endmodule
