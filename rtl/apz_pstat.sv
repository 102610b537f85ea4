module apz_pstat
  import apz_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // beats from the ingest
    input logic                   i_fe_valid,
    input logic  [    BEAT_W-1:0] i_fe_data,
    input logic  [     LANES-1:0] i_fe_erased,
    input logic  [BEAT_IDX_W-1:0] i_fe_beat,
    input logic                   i_fe_sym_last,
    input logic                   i_fe_cw_first,
    input logic                   i_fe_cw_last,
    input logic                   i_fe_commit,
    input desc_t                  i_fe_desc,
    input logic                   i_fe_discard,
    input logic                   i_fe_lost,

    // symbols to the channel store
    output logic                  o_sym_valid,
    output sym_t                  o_sym,
    output logic                  o_sym_cw_last,
    output logic  [OVF_CNT_W-1:0] o_sym_ovf_count,
    output logic                  o_ev_commit,
    output desc_t                 o_ev_desc,
    output logic                  o_ev_discard,
    output logic                  o_ev_lost
);

  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned RANK_W = $clog2(2 * NZ_MAX);
  localparam int unsigned NZ_CNT_W = $clog2(NZ_MAX + 2);
  localparam int unsigned LANE_CNT_W = $clog2(LANES + 1);
  localparam int unsigned STAGES = 3;

  typedef pair_t [NZ_MAX-1:0] list_t;

  // merge two count-descending lists, the first list wins ties because it holds the lower slots
  function automatic list_t merge_lists(input list_t lower, input list_t upper);
    list_t              merged;
    logic  [RANK_W-1:0] rank;
    merged = '0;
    for (int i = 0; i < NZ_MAX; i++) begin
      rank = RANK_W'(i);
      for (int j = 0; j < NZ_MAX; j++) begin
        if (upper[j].count > lower[i].count) rank = rank + 1'b1;
      end
      for (int r = 0; r < NZ_MAX; r++) begin
        if (rank == RANK_W'(r)) merged[r] = merged[r] | lower[i];
      end
    end
    for (int j = 0; j < NZ_MAX; j++) begin
      rank = RANK_W'(j);
      for (int i = 0; i < NZ_MAX; i++) begin
        if (lower[i].count >= upper[j].count) rank = rank + 1'b1;
      end
      for (int r = 0; r < NZ_MAX; r++) begin
        if (rank == RANK_W'(r)) merged[r] = merged[r] | upper[j];
      end
    end
    return merged;
  endfunction

  // stage 1: lane ranks
  logic  [   COUNT_W-1:0] key             [ LANES];
  logic  [     LANES-1:0] sel             [NZ_MAX];
  logic  [LANE_CNT_W-1:0] fired;
  logic                   erased_any;
  logic  [    LANE_W-1:0] erased_first;
  logic  [    LANE_W-1:0] erased_last;

  logic                   valid1_r;
  logic  [   COUNT_W-1:0] key1_r          [ LANES];
  logic  [     LANES-1:0] sel1_r          [NZ_MAX];
  logic  [LANE_CNT_W-1:0] fired1_r;
  logic                   erased_any1_r;
  logic  [    LANE_W-1:0] erased_first1_r;
  logic  [    LANE_W-1:0] erased_last1_r;
  logic  [BEAT_IDX_W-1:0] beat1_r;
  logic                   sym_last1_r;
  logic                   cw_first1_r;
  logic                   cw_last1_r;

  // stage 2: pairs and erasures of one beat
  list_t                  beat_pairs;
  logic                   valid2_r;
  list_t                  pairs2_r;
  logic  [LANE_CNT_W-1:0] fired2_r;
  span_t                  span2_r;
  logic  [BEAT_IDX_W-1:0] beat2_r;
  logic                   sym_last2_r;
  logic                   cw_first2_r;
  logic                   cw_last2_r;

  // stage 3: running symbol
  logic                   sym_first;
  list_t                  list_r;
  list_t                  list_nxt;
  span_t                  span_r;
  span_t                  span_nxt;
  logic  [  NZ_CNT_W-1:0] nz_r;
  logic  [  NZ_CNT_W-1:0] nz_nxt;
  logic                   overflow;
  logic  [ OVF_CNT_W-1:0] ovf_cw_r;
  logic  [ OVF_CNT_W-1:0] ovf_cw_nxt;
  logic                   sym_valid_r;
  sym_t                   sym_r;
  logic                   sym_cw_last_r;
  logic  [ OVF_CNT_W-1:0] sym_ovf_r;

  // codeword events, delayed to stay in order with the symbols
  logic  [    STAGES-1:0] commit_dly_r;
  logic  [    STAGES-1:0] discard_dly_r;
  logic  [    STAGES-1:0] lost_dly_r;
  desc_t                  desc_dly_r      [STAGES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      key[lane] = i_fe_erased[lane] ? '0 : i_fe_data[lane*COUNT_W+:COUNT_W];
    end
  end

  // rank of a lane among the nonzero observed lanes, lower lane first on equal counts
  always_comb begin
    logic [LANE_CNT_W-1:0] rank;
    for (int r = 0; r < NZ_MAX; r++) sel[r] = '0;
    fired = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      rank = '0;
      for (int other = 0; other < LANES; other++) begin
        if (other < lane && key[other] >= key[lane]) rank = rank + 1'b1;
        if (other > lane && key[other] > key[lane]) rank = rank + 1'b1;
      end
      for (int r = 0; r < NZ_MAX; r++) begin
        sel[r][lane] = (key[lane] != '0) && (rank == LANE_CNT_W'(r));
      end
      if (key[lane] != '0) fired = fired + 1'b1;
    end
  end

  always_comb begin
    erased_any   = |i_fe_erased;
    erased_first = '0;
    erased_last  = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (i_fe_erased[lane]) erased_first = LANE_W'(lane);
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_fe_erased[lane]) erased_last = LANE_W'(lane);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fe_valid) begin
      key1_r <= key;
      sel1_r <= sel;
      fired1_r <= fired;
      erased_any1_r <= erased_any;
      erased_first1_r <= erased_first;
      erased_last1_r <= erased_last;
      beat1_r <= i_fe_beat;
      sym_last1_r <= i_fe_sym_last;
      cw_first1_r <= i_fe_cw_first;
      cw_last1_r <= i_fe_cw_last;
    end
  end

  // stage 2
  always_comb begin
    beat_pairs = '0;
    for (int r = 0; r < NZ_MAX; r++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (sel1_r[r][lane]) begin
          beat_pairs[r].slot  = beat_pairs[r].slot | {beat1_r, LANE_W'(lane)};
          beat_pairs[r].count = beat_pairs[r].count | key1_r[lane];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid1_r) begin
      pairs2_r <= beat_pairs;
      fired2_r <= fired1_r;
      span2_r.valid <= erased_any1_r;
      span2_r.first <= erased_any1_r ? {beat1_r, erased_first1_r} : '0;
      span2_r.last <= erased_any1_r ? {beat1_r, erased_last1_r} : '0;
      beat2_r <= beat1_r;
      sym_last2_r <= sym_last1_r;
      cw_first2_r <= cw_first1_r;
      cw_last2_r <= cw_last1_r;
    end
  end

  // stage 3: merge into the running symbol
  assign sym_first = (beat2_r == '0);

  always_comb begin
    logic [NZ_CNT_W:0] nz_sum;
    list_nxt = merge_lists(sym_first ? '0 : list_r, pairs2_r);

    if (sym_first) span_nxt = span2_r;
    else begin
      span_nxt = span_r;
      if (span2_r.valid) begin
        if (!span_r.valid) span_nxt.first = span2_r.first;
        span_nxt.valid = 1'b1;
        span_nxt.last  = span2_r.last;
      end
    end

    nz_sum = (NZ_CNT_W + 1)'(sym_first ? '0 : nz_r) + (NZ_CNT_W + 1)'(fired2_r);
    if (fired2_r > LANE_CNT_W'(NZ_MAX + 1)) nz_sum = (NZ_CNT_W + 1)'(NZ_MAX + 1);
    if (nz_sum > (NZ_CNT_W + 1)'(NZ_MAX + 1)) nz_sum = (NZ_CNT_W + 1)'(NZ_MAX + 1);
    nz_nxt = NZ_CNT_W'(nz_sum);
    overflow = (nz_nxt > NZ_CNT_W'(NZ_MAX));

    ovf_cw_nxt = cw_first2_r ? '0 : ovf_cw_r;
    if (sym_last2_r && overflow) ovf_cw_nxt = ovf_cw_nxt + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (valid2_r) begin
      list_r <= list_nxt;
      span_r <= span_nxt;
      nz_r <= nz_nxt;
      ovf_cw_r <= ovf_cw_nxt;
    end
    if (valid2_r && sym_last2_r) begin
      sym_r.pairs <= list_nxt;
      sym_r.span <= span_nxt;
      sym_r.overflow <= overflow;
      sym_cw_last_r <= cw_last2_r;
      sym_ovf_r <= ovf_cw_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid1_r <= 1'b0;
      valid2_r <= 1'b0;
      sym_valid_r <= 1'b0;
      commit_dly_r <= '0;
      discard_dly_r <= '0;
      lost_dly_r <= '0;
    end else begin
      valid1_r <= i_fe_valid;
      valid2_r <= valid1_r;
      sym_valid_r <= valid2_r && sym_last2_r;
      commit_dly_r <= {commit_dly_r[STAGES-2:0], i_fe_commit};
      discard_dly_r <= {discard_dly_r[STAGES-2:0], i_fe_discard};
      lost_dly_r <= {lost_dly_r[STAGES-2:0], i_fe_lost};
    end
  end

  always_ff @(posedge i_clk) begin
    desc_dly_r[0] <= i_fe_desc;
    for (int stage = 1; stage < STAGES; stage++) desc_dly_r[stage] <= desc_dly_r[stage-1];
  end

  assign o_sym_valid = sym_valid_r;
  assign o_sym = sym_r;
  assign o_sym_cw_last = sym_cw_last_r;
  assign o_sym_ovf_count = sym_ovf_r;
  assign o_ev_commit = commit_dly_r[STAGES-1];
  assign o_ev_desc = desc_dly_r[STAGES-1];
  assign o_ev_discard = discard_dly_r[STAGES-1];
  assign o_ev_lost = lost_dly_r[STAGES-1];

  if (!PARAMS_OK) begin : g_params
    $error("apz_pstat: build parameters out of range");
  end

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fe_valid && i_fe_cw_first |-> i_fe_beat == '0)
  else $error("apz_pstat: codeword does not start on a symbol boundary");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fe_valid && i_fe_cw_last |-> i_fe_sym_last)
  else $error("apz_pstat: codeword does not end on a symbol boundary");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_fe_lost && i_fe_valid))
  else $error("apz_pstat: sync loss together with a beat");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_fe_commit && i_fe_discard))
  else $error("apz_pstat: commit and discard together");

  // pair order
  for (genvar n = 1; n < NZ_MAX; n++) begin : g_order
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_sym_valid |-> (o_sym.pairs[n].count < o_sym.pairs[n-1].count) ||
        ((o_sym.pairs[n].count == o_sym.pairs[n-1].count) &&
         ((o_sym.pairs[n].count == '0) || (o_sym.pairs[n].slot > o_sym.pairs[n-1].slot))))
    else $error("apz_pstat: pairs out of order");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sym_valid && o_sym.span.valid |-> o_sym.span.first <= o_sym.span.last)
  else $error("apz_pstat: erasure span reversed");
`endif

endmodule
