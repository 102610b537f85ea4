module apz_inner_lanes
  import apz_pkg::*;
  import apz_inner_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_valid,
    input  mode_e                             i_mode,
    input  logic                              i_half,
    input  erase_sums_t                       i_erase_sums,
    input  sym_t        [  MAX_SEGS-1:0]      i_sym,
    input  llr_t        [  IL_LANES-1:0]      i_prior,
    output tree_t       [SLOT_LANES-1:0][1:0] o_gamma
);

  // stage 1: pair metrics, slot and span compares
  pair_metric_t [    GROUPS-1:0][     NZ_MAX-1:0]             metric1_r;
  logic         [SLOT_LANES-1:0][            1:0][NZ_MAX-1:0] match1_r;
  ap_mask_t     [SLOT_LANES-1:0][            1:0]             held1_r;

  // stage 2: erasure sums
  pair_metric_t [    GROUPS-1:0][     NZ_MAX-1:0]             metric2_r;
  logic         [SLOT_LANES-1:0][            1:0][NZ_MAX-1:0] match2_r;
  pair_metric_t [SLOT_LANES-1:0][            1:0]             erase2_r;

  // stage 3: channel metrics and prior sums
  pair_metric_t [SLOT_LANES-1:0][            1:0]             ch3_r;
  psum_t        [    GROUPS-1:0][GROUP_LANES-1:0]             psum3_r;

  // priors wait for the channel metrics
  llr_t         [           1:0][   IL_LANES-1:0]             prior_r;
  logic         [           1:0]                              half_r;

  always_ff @(posedge i_clk) begin
    prior_r <= {prior_r[0], i_prior};
    half_r  <= {half_r[0], i_half};
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    llr_t  [MAX_BITS-1:0] prior;
    psum_t [         7:0] low_sum;
    psum_t [         1:0] high_sum;

    always_ff @(posedge i_clk) begin
      for (int n = 0; n < NZ_MAX; n++)
      metric1_r[g][n] <= i_sym[group_seg(i_mode, g)].pairs[n].metric;
      metric2_r[g] <= metric1_r[g];
    end

    // prior sums
    always_comb begin
      for (int b = 0; b < MAX_BITS; b++) prior[b] = group_prior(i_mode, prior_r[1], g, b);

      for (int x = 0; x < 8; x++) begin
        low_sum[x] = '0;
        for (int b = 0; b < 3; b++) begin
          if (x[b]) low_sum[x] = low_sum[x] + psum_t'(prior[b]);
        end
      end

      // word bits 4 and 5 are the group index, bit 6 the half
      for (int y = 0; y < 2; y++) begin
        high_sum[y] = y[0] ? psum_t'(prior[3]) : '0;
        if (g % 2 == 1) high_sum[y] = high_sum[y] + psum_t'(prior[4]);
        if (g / 2 == 1) high_sum[y] = high_sum[y] + psum_t'(prior[5]);
        if (half_r[1]) high_sum[y] = high_sum[y] + psum_t'(prior[6]);
      end
    end

    always_ff @(posedge i_clk) begin
      for (int u = 0; u < GROUP_LANES; u++) begin
        psum3_r[g][u] <= low_sum[u%8] + high_sum[u/8];
      end
    end
  end

  tree_t [SLOT_LANES-1:0][1:0] gamma_r;

  for (genvar l = 0; l < SLOT_LANES; l++) begin : g_lane
    localparam int unsigned G = l / GROUP_LANES;
    slot_t [        NZ_MAX-1:0] pair_slot;
    span_t [N_APERTURE_MAX-1:0] span;
    slot_t                      slot;
    slot_t [               1:0] edge_slot;

    always_comb begin
      for (int n = 0; n < NZ_MAX; n++) pair_slot[n] = i_sym[group_seg(i_mode, G)].pairs[n].slot;
      span = i_sym[group_seg(i_mode, G)].spans;
      slot = lane_slot(i_mode, i_half, 6'(l));
      edge_slot[0] = slot;
      edge_slot[1] = slot ^ slot_t'(1);
    end

    // slot and span compares
    always_ff @(posedge i_clk) begin
      for (int s = 0; s < 2; s++) begin
        for (int n = 0; n < NZ_MAX; n++) begin
          match1_r[l][s][n] <= pair_slot[n] == edge_slot[s];
        end
        for (int a = 0; a < N_APERTURE_MAX; a++) begin
          held1_r[l][s][a] <= span[a].valid && (edge_slot[s] >= span[a].first) &&
              (edge_slot[s] <= span[a].last);
        end
      end
    end

    // erasure sums
    always_ff @(posedge i_clk) begin
      match2_r[l] <= match1_r[l];
      for (int s = 0; s < 2; s++) erase2_r[l][s] <= i_erase_sums[held1_r[l][s]];
    end

    // pair metric of the edge slot, 0 without a pair, plus the erasure sum
    always_ff @(posedge i_clk) begin
      for (int s = 0; s < 2; s++) begin
        pair_metric_t pair;
        pair = '0;
        for (int n = 0; n < NZ_MAX; n++) begin
          if (match2_r[l][s][n]) pair = pair | metric2_r[G][n];
        end
        ch3_r[l][s] <= usat_ch((CH_W + 1)'(pair) + (CH_W + 1)'(erase2_r[l][s]));
      end
    end

    // edge gammas
    always_ff @(posedge i_clk) begin
      for (int s = 0; s < 2; s++) begin
        gamma_r[l][s] <= tree_t'(ch3_r[l][s]) + tree_t'(psum3_r[G][l%GROUP_LANES]);
      end
    end
  end

  assign o_gamma = gamma_r;

`ifndef SYNTHESIS
  logic [1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[0], i_valid};
  end

  // the half select exists only at M = 128
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_half |-> i_mode == MODE_M128);

  // pairs with a metric sit on distinct slots, so at most one reaches an edge
  for (genvar l = 0; l < SLOT_LANES; l++) begin : g_check
    for (genvar s = 0; s < 2; s++) begin : g_edge
      logic [NZ_MAX-1:0] hit;
      for (genvar n = 0; n < NZ_MAX; n++) begin : g_pair
        assign hit[n] = match2_r[l][s][n] && (metric2_r[l/GROUP_LANES][n] != '0);
      end
      assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[1] |-> $onehot0(hit));
    end
  end

  // the stages are those the pass latency counts
  if (LANE_LAT != 4) begin : g_lat_check
    $error("apz_inner_lanes: LANE_LAT does not match the stages");
  end
`endif

endmodule
