module apz_inner_lanes
  import apz_pkg::*;
  import apz_inner_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_valid,
    input  mode_e                        i_mode,
    input  logic                         i_half,
    input  scale_t                       i_scale,
    input  erase_t                       i_erase,
    input  sym_t   [  MAX_SEGS-1:0]      i_sym,
    input  llr_t   [  IL_LANES-1:0]      i_prior,
    output tree_t  [SLOT_LANES-1:0][1:0] o_gamma
);

  typedef logic [CH_W-1:0] metric_t;

  metric_t [    GROUPS-1:0][     NZ_MAX-1:0]             product_r;
  psum_t   [    GROUPS-1:0][GROUP_LANES-1:0]             psum_r;
  logic    [SLOT_LANES-1:0][            1:0][NZ_MAX-1:0] match_r;
  logic    [SLOT_LANES-1:0][            1:0]             erased_r;

  // pair products and prior sums
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    count_t [  NZ_MAX-1:0] count;
    llr_t   [MAX_BITS-1:0] prior;
    psum_t  [         7:0] low_sum;
    psum_t  [         1:0] high_sum;

    always_comb begin
      for (int n = 0; n < NZ_MAX; n++) count[n] = i_sym[group_seg(i_mode, g)].pairs[n].count;
      for (int b = 0; b < MAX_BITS; b++) prior[b] = group_prior(i_mode, i_prior, g, b);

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
        if (i_half) high_sum[y] = high_sum[y] + psum_t'(prior[6]);
      end
    end

    always_ff @(posedge i_clk) begin
      for (int n = 0; n < NZ_MAX; n++) begin
        product_r[g][n] <= metric_t'(count[n]) * metric_t'(i_scale);
      end
      for (int u = 0; u < GROUP_LANES; u++) begin
        psum_r[g][u] <= low_sum[u%8] + high_sum[u/8];
      end
    end
  end

  tree_t [SLOT_LANES-1:0][1:0] gamma_r;

  // slot matches per lane
  for (genvar l = 0; l < SLOT_LANES; l++) begin : g_lane
    localparam int unsigned G = l / GROUP_LANES;
    slot_t [NZ_MAX-1:0] pair_slot;
    span_t span;
    slot_t slot;
    slot_t [1:0] edge_slot;

    always_comb begin
      for (int n = 0; n < NZ_MAX; n++) pair_slot[n] = i_sym[group_seg(i_mode, G)].pairs[n].slot;
      span = i_sym[group_seg(i_mode, G)].span;
      slot = lane_slot(i_mode, i_half, 6'(l));
      edge_slot[0] = slot;
      edge_slot[1] = slot ^ slot_t'(1);
    end

    always_ff @(posedge i_clk) begin
      for (int s = 0; s < 2; s++) begin
        for (int n = 0; n < NZ_MAX; n++) begin
          match_r[l][s][n] <= pair_slot[n] == edge_slot[s];
        end
        erased_r[l][s] <= span.valid && (edge_slot[s] >= span.first) && (edge_slot[s] <= span.last);
      end
    end

    // edge gammas
    always_ff @(posedge i_clk) begin
      for (int s = 0; s < 2; s++) begin
        metric_t metric;
        metric = '0;
        for (int n = 0; n < NZ_MAX; n++) begin
          if (match_r[l][s][n]) metric = metric | product_r[G][n];
        end
        if (erased_r[l][s]) metric = metric_t'(i_erase);
        gamma_r[l][s] <= tree_t'(metric) + tree_t'(psum_r[G][l%GROUP_LANES]);
      end
    end
  end

  assign o_gamma = gamma_r;

`ifndef SYNTHESIS
  logic valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= 1'b0;
    else valid_r <= i_valid;
  end

  // the half select exists only at M = 128
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_half |-> i_mode == MODE_M128);

  // pairs with a count sit on distinct slots, so at most one product reaches an edge
  for (genvar l = 0; l < SLOT_LANES; l++) begin : g_check
    for (genvar s = 0; s < 2; s++) begin : g_edge
      logic [NZ_MAX-1:0] hit;
      for (genvar n = 0; n < NZ_MAX; n++) begin : g_pair
        assign hit[n] = match_r[l][s][n] && (product_r[l/GROUP_LANES][n] != '0);
      end
      assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r |-> $onehot0(hit));
    end
  end
`endif

endmodule
