module apz_pstat
  import apz_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // beats from the ingest
    input logic                                      i_fe_valid,
    input logic     [N_APERTURE_MAX-1:0][BEAT_W-1:0] i_fe_data,
    input logic     [N_APERTURE_MAX-1:0][ LANES-1:0] i_fe_erased,
    input ap_mask_t                                  i_fe_absent,
    input logic     [    BEAT_IDX_W-1:0]             i_fe_beat,
    input logic                                      i_fe_sym_last,
    input logic                                      i_fe_cw_first,
    input logic                                      i_fe_cw_last,
    input logic                                      i_fe_commit,
    input desc_t                                     i_fe_desc,
    input logic                                      i_fe_discard,
    input logic                                      i_fe_lost,

    // symbols to the channel store
    output logic                     o_sym_valid,
    output sym_t                     o_sym,
    output logic                     o_sym_cw_last,
    output logic     [OVF_CNT_W-1:0] o_sym_ovf_count,
    output ap_mask_t                 o_sym_absent,
    output logic                     o_ev_commit,
    output desc_t                    o_ev_desc,
    output logic                     o_ev_discard,
    output logic                     o_ev_lost
);

  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned RANK_W = $clog2(2 * NZ_MAX);
  localparam int unsigned NZ_CNT_W = $clog2(NZ_MAX + 2);
  localparam int unsigned LANE_CNT_W = $clog2(LANES + 1);
  localparam int unsigned PRODUCT_W = COUNT_W + SCALE_W;
  localparam int unsigned SUM_W = PRODUCT_W + $clog2(N_APERTURE_MAX);
  localparam int unsigned KEY_W = CH_W + 1;

  // the latest commit reaches the descriptor input three cycles after the codeword's first beat,
  // behind a provisional codeword, so the beats wait that long ahead of the multiply
  localparam int unsigned BIND_DELAY = 3;
  localparam int unsigned STAGES = BIND_DELAY + 5;
  localparam int unsigned HELD_DESCS = 2;
  localparam pair_metric_t METRIC_MAX = '1;

  typedef logic [KEY_W-1:0] key_t;

  // the sort key holds a used bit above the metric, so that a pair of metric 0 still ranks above
  // an unused entry
  typedef struct packed {
    key_t  key;
    slot_t slot;
  } entry_t;

  typedef entry_t [NZ_MAX-1:0] list_t;
  typedef logic [PRODUCT_W-1:0] product_t;

  // erasures of one aperture in one beat
  typedef struct packed {
    logic              any;
    logic [LANE_W-1:0] first;
    logic [LANE_W-1:0] last;
    logic              last_lane;
  } beat_erasure_t;

  typedef beat_erasure_t [N_APERTURE_MAX-1:0] beat_erasures_t;

  // position of a beat in its symbol and codeword
  typedef struct packed {
    logic [BEAT_IDX_W-1:0] beat;
    logic                  sym_last;
    logic                  cw_first;
    logic                  cw_last;
  } tag_t;

  // a beat on its way to the multiply, erased counts already cleared
  typedef struct packed {
    logic [N_APERTURE_MAX-1:0][BEAT_W-1:0] counts;
    beat_erasures_t                        erasures;
    tag_t                                  tag;
  } beat_t;

  // merge two key-descending lists, the first list wins ties because it holds the lower slots
  function automatic list_t merge_lists(input list_t lower, input list_t upper);
    list_t              merged;
    logic  [RANK_W-1:0] rank;
    merged = '0;
    for (int i = 0; i < NZ_MAX; i++) begin
      rank = RANK_W'(i);
      for (int j = 0; j < NZ_MAX; j++) begin
        if (upper[j].key > lower[i].key) rank = rank + 1'b1;
      end
      for (int r = 0; r < NZ_MAX; r++) begin
        if (rank == RANK_W'(r)) merged[r] = merged[r] | lower[i];
      end
    end
    for (int j = 0; j < NZ_MAX; j++) begin
      rank = RANK_W'(j);
      for (int i = 0; i < NZ_MAX; i++) begin
        if (lower[i].key >= upper[j].key) rank = rank + 1'b1;
      end
      for (int r = 0; r < NZ_MAX; r++) begin
        if (rank == RANK_W'(r)) merged[r] = merged[r] | upper[j];
      end
    end
    return merged;
  endfunction

  // bind delay
  beat_t                                          beat_in;
  logic           [    BIND_DELAY-1:0]            valid_dly_r;
  beat_t                                          beat_dly_r    [BIND_DELAY];
  logic                                           delayed_valid;
  beat_t                                          delayed_beat;

  // stage 1: products of count and scale
  scale_t         [N_APERTURE_MAX-1:0]            scale_r;
  scale_t         [N_APERTURE_MAX-1:0]            scale;
  product_t       [N_APERTURE_MAX-1:0][LANES-1:0] product;
  logic           [         LANES-1:0]            lane_fired;

  logic                                           valid1_r;
  product_t       [N_APERTURE_MAX-1:0][LANES-1:0] product1_r;
  logic           [         LANES-1:0]            lane_fired1_r;
  beat_erasures_t                                 erasures1_r;
  tag_t                                           tag1_r;

  // stage 2: saturated pair metric of every lane
  key_t           [         LANES-1:0]            key;
  logic                                           valid2_r;
  key_t           [         LANES-1:0]            key2_r;
  beat_erasures_t                                 erasures2_r;
  tag_t                                           tag2_r;

  // stage 3: lane ranks
  logic           [         LANES-1:0]            sel           [    NZ_MAX];
  logic           [    LANE_CNT_W-1:0]            fired;
  logic                                           valid3_r;
  key_t           [         LANES-1:0]            key3_r;
  logic           [         LANES-1:0]            sel3_r        [    NZ_MAX];
  logic           [    LANE_CNT_W-1:0]            fired3_r;
  beat_erasures_t                                 erasures3_r;
  tag_t                                           tag3_r;

  // stage 4: pairs and spans of one beat
  list_t                                          beat_list;
  logic                                           valid4_r;
  list_t                                          list4_r;
  logic           [    LANE_CNT_W-1:0]            fired4_r;
  span_t          [N_APERTURE_MAX-1:0]            span4_r;
  logic           [N_APERTURE_MAX-1:0]            last_lane4_r;
  tag_t                                           tag4_r;

  // stage 5: running symbol
  logic                                           sym_first;
  list_t                                          list_r;
  list_t                                          list_nxt;
  span_t          [N_APERTURE_MAX-1:0]            span_r;
  span_t          [N_APERTURE_MAX-1:0]            span_nxt;
  span_t          [N_APERTURE_MAX-1:0]            span_out;
  logic           [      NZ_CNT_W-1:0]            nz_r;
  logic           [      NZ_CNT_W-1:0]            nz_nxt;
  logic                                           overflow;
  logic           [     OVF_CNT_W-1:0]            ovf_cw_r;
  logic           [     OVF_CNT_W-1:0]            ovf_cw_nxt;
  logic                                           sym_valid_r;
  sym_t                                           sym_r;
  logic                                           sym_cw_last_r;
  logic           [     OVF_CNT_W-1:0]            sym_ovf_r;

  // codeword events, delayed to stay in order with the symbols
  logic           [        STAGES-1:0]            commit_dly_r;
  logic           [        STAGES-1:0]            discard_dly_r;
  logic           [        STAGES-1:0]            lost_dly_r;
  ap_mask_t                                       absent_dly_r  [    STAGES];

  // descriptors of the commits in flight
  desc_t                                          desc_held_r   [HELD_DESCS];
  logic                                           desc_wr_r;
  logic                                           desc_rd_r;

  // bind delay, with the erased counts cleared and the erased lanes of each aperture found first
  always_comb begin
    beat_in = '0;
    for (int a = 0; a < N_APERTURE_MAX; a++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (!i_fe_erased[a][lane]) begin
          beat_in.counts[a][lane*COUNT_W+:COUNT_W] = i_fe_data[a][lane*COUNT_W+:COUNT_W];
        end
      end

      beat_in.erasures[a].any = |i_fe_erased[a];
      beat_in.erasures[a].last_lane = i_fe_erased[a][LANES-1];
      for (int lane = LANES - 1; lane >= 0; lane--) begin
        if (i_fe_erased[a][lane]) beat_in.erasures[a].first = LANE_W'(lane);
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (i_fe_erased[a][lane]) beat_in.erasures[a].last = LANE_W'(lane);
      end
    end
    beat_in.tag.beat = i_fe_beat;
    beat_in.tag.sym_last = i_fe_sym_last;
    beat_in.tag.cw_first = i_fe_cw_first;
    beat_in.tag.cw_last = i_fe_cw_last;
  end

  always_ff @(posedge i_clk) begin
    if (i_fe_valid) beat_dly_r[0] <= beat_in;
    for (int stage = 1; stage < BIND_DELAY; stage++) begin
      if (valid_dly_r[stage-1]) beat_dly_r[stage] <= beat_dly_r[stage-1];
    end
  end

  assign delayed_valid = valid_dly_r[BIND_DELAY-1];
  assign delayed_beat = beat_dly_r[BIND_DELAY-1];

  // scales of the job that commits the codeword, or of the head job at the first beat of a
  // provisional one, which keeps its descriptor until its commit
  assign scale = delayed_beat.tag.cw_first ? i_fe_desc.scale : scale_r;

  always_ff @(posedge i_clk) begin
    if (delayed_valid && delayed_beat.tag.cw_first) scale_r <= i_fe_desc.scale;
  end

  // stage 1
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_fired[lane] = 1'b0;
      for (int a = 0; a < N_APERTURE_MAX; a++) begin
        product[a][lane] = PRODUCT_W'(delayed_beat.counts[a][lane*COUNT_W+:COUNT_W]) * scale[a];
        if (delayed_beat.counts[a][lane*COUNT_W+:COUNT_W] != '0) lane_fired[lane] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (delayed_valid) begin
      product1_r <= product;
      lane_fired1_r <= lane_fired;
      erasures1_r <= delayed_beat.erasures;
      tag1_r <= delayed_beat.tag;
    end
  end

  // stage 2
  always_comb begin
    logic [SUM_W-1:0] sum;
    for (int lane = 0; lane < LANES; lane++) begin
      sum = '0;
      for (int a = 0; a < N_APERTURE_MAX; a++) sum = sum + SUM_W'(product1_r[a][lane]);
      key[lane][KEY_W-1]  = lane_fired1_r[lane];
      key[lane][CH_W-1:0] = (sum > SUM_W'(METRIC_MAX)) ? METRIC_MAX : CH_W'(sum);
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid1_r) begin
      key2_r <= key;
      erasures2_r <= erasures1_r;
      tag2_r <= tag1_r;
    end
  end

  // stage 3: rank of a lane among the fired lanes, lower lane first on equal metrics
  always_comb begin
    logic [LANE_CNT_W-1:0] rank;
    for (int r = 0; r < NZ_MAX; r++) sel[r] = '0;
    fired = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      rank = '0;
      for (int other = 0; other < LANES; other++) begin
        if (other < lane && key2_r[other] >= key2_r[lane]) rank = rank + 1'b1;
        if (other > lane && key2_r[other] > key2_r[lane]) rank = rank + 1'b1;
      end
      for (int r = 0; r < NZ_MAX; r++) begin
        sel[r][lane] = key2_r[lane][KEY_W-1] && (rank == LANE_CNT_W'(r));
      end
      if (key2_r[lane][KEY_W-1]) fired = fired + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid2_r) begin
      key3_r <= key2_r;
      sel3_r <= sel;
      fired3_r <= fired;
      erasures3_r <= erasures2_r;
      tag3_r <= tag2_r;
    end
  end

  // stage 4
  always_comb begin
    beat_list = '0;
    for (int r = 0; r < NZ_MAX; r++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (sel3_r[r][lane]) begin
          beat_list[r].key  = beat_list[r].key | key3_r[lane];
          beat_list[r].slot = beat_list[r].slot | {tag3_r.beat, LANE_W'(lane)};
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid3_r) begin
      list4_r  <= beat_list;
      fired4_r <= fired3_r;
      for (int a = 0; a < N_APERTURE_MAX; a++) begin
        span4_r[a].valid <= erasures3_r[a].any;
        span4_r[a].first <= erasures3_r[a].any ? {tag3_r.beat, erasures3_r[a].first} : '0;
        span4_r[a].last  <= erasures3_r[a].any ? {tag3_r.beat, erasures3_r[a].last} : '0;
        last_lane4_r[a]  <= erasures3_r[a].last_lane;
      end
      tag4_r <= tag3_r;
    end
  end

  // stage 5: merge into the running symbol
  assign sym_first = (tag4_r.beat == '0);

  always_comb begin
    logic [NZ_CNT_W:0] nz_sum;
    list_nxt = merge_lists(sym_first ? '0 : list_r, list4_r);

    for (int a = 0; a < N_APERTURE_MAX; a++) begin
      if (sym_first) span_nxt[a] = span4_r[a];
      else begin
        span_nxt[a] = span_r[a];
        if (span4_r[a].valid) begin
          if (!span_r[a].valid) span_nxt[a].first = span4_r[a].first;
          span_nxt[a].valid = 1'b1;
          span_nxt[a].last  = span4_r[a].last;
        end
      end

      // a span from the first slot to the last is dropped
      if (span_nxt[a].valid && (span_nxt[a].first == '0) && last_lane4_r[a]) span_out[a] = '0;
      else span_out[a] = span_nxt[a];
    end

    nz_sum = (NZ_CNT_W + 1)'(sym_first ? '0 : nz_r) + (NZ_CNT_W + 1)'(fired4_r);
    if (fired4_r > LANE_CNT_W'(NZ_MAX + 1)) nz_sum = (NZ_CNT_W + 1)'(NZ_MAX + 1);
    if (nz_sum > (NZ_CNT_W + 1)'(NZ_MAX + 1)) nz_sum = (NZ_CNT_W + 1)'(NZ_MAX + 1);
    nz_nxt = NZ_CNT_W'(nz_sum);
    overflow = (nz_nxt > NZ_CNT_W'(NZ_MAX));

    ovf_cw_nxt = tag4_r.cw_first ? '0 : ovf_cw_r;
    if (tag4_r.sym_last && overflow) ovf_cw_nxt = ovf_cw_nxt + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (valid4_r) begin
      list_r <= list_nxt;
      span_r <= span_nxt;
      nz_r <= nz_nxt;
      ovf_cw_r <= ovf_cw_nxt;
    end
    if (valid4_r && tag4_r.sym_last) begin
      for (int n = 0; n < NZ_MAX; n++) begin
        sym_r.pairs[n].slot   <= list_nxt[n].slot;
        sym_r.pairs[n].metric <= list_nxt[n].key[CH_W-1:0];
      end
      sym_r.spans <= span_out;
      sym_r.overflow <= overflow;
      sym_cw_last_r <= tag4_r.cw_last;
      sym_ovf_r <= ovf_cw_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_dly_r <= '0;
      valid1_r <= 1'b0;
      valid2_r <= 1'b0;
      valid3_r <= 1'b0;
      valid4_r <= 1'b0;
      sym_valid_r <= 1'b0;
      commit_dly_r <= '0;
      discard_dly_r <= '0;
      lost_dly_r <= '0;
      desc_wr_r <= 1'b0;
      desc_rd_r <= 1'b0;
    end else begin
      valid_dly_r <= {valid_dly_r[BIND_DELAY-2:0], i_fe_valid};
      valid1_r <= delayed_valid;
      valid2_r <= valid1_r;
      valid3_r <= valid2_r;
      valid4_r <= valid3_r;
      sym_valid_r <= valid4_r && tag4_r.sym_last;
      commit_dly_r <= {commit_dly_r[STAGES-2:0], i_fe_commit};
      discard_dly_r <= {discard_dly_r[STAGES-2:0], i_fe_discard};
      lost_dly_r <= {lost_dly_r[STAGES-2:0], i_fe_lost};
      if (i_fe_commit) desc_wr_r <= !desc_wr_r;
      if (o_ev_commit) desc_rd_r <= !desc_rd_r;
    end
  end

  // the descriptor is kept only for the commits in flight, at most two because only a provisional
  // commit and the one behind it come closer than a codeword
  always_ff @(posedge i_clk) begin
    if (i_fe_commit) desc_held_r[desc_wr_r] <= i_fe_desc;
    absent_dly_r[0] <= i_fe_absent;
    for (int stage = 1; stage < STAGES; stage++) absent_dly_r[stage] <= absent_dly_r[stage-1];
  end

  assign o_sym_valid = sym_valid_r;
  assign o_sym = sym_r;
  assign o_sym_cw_last = sym_cw_last_r;
  assign o_sym_ovf_count = sym_ovf_r;
  assign o_sym_absent = absent_dly_r[STAGES-1];
  assign o_ev_commit = commit_dly_r[STAGES-1];
  assign o_ev_desc = desc_held_r[desc_rd_r];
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

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fe_commit |-> $countones(
      commit_dly_r[STAGES-2:0]
  ) <= 1)
  else $error("apz_pstat: more commits in flight than descriptors held");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) desc_wr_r == (desc_rd_r ^ ^commit_dly_r))
  else $error("apz_pstat: descriptor pointers out of step with the commits in flight");

  // pair order, the used entries ahead of the unused ones, which are (0, 0)
  for (genvar n = 1; n < NZ_MAX; n++) begin : g_order
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid4_r && tag4_r.sym_last |-> (list_nxt[n].key < list_nxt[n-1].key) ||
        ((list_nxt[n].key == list_nxt[n-1].key) &&
         (!list_nxt[n].key[KEY_W-1] || (list_nxt[n].slot > list_nxt[n-1].slot))))
    else $error("apz_pstat: pairs out of order");
  end

  for (genvar n = 0; n < NZ_MAX; n++) begin : g_unused
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid4_r && tag4_r.sym_last && !list_nxt[n].key[KEY_W-1] |-> list_nxt[n] == '0)
    else $error("apz_pstat: unused pair not cleared");
  end

  for (genvar a = 0; a < N_APERTURE_MAX; a++) begin : g_span
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_sym_valid && o_sym.spans[a].valid |-> o_sym.spans[a].first <= o_sym.spans[a].last)
    else $error("apz_pstat: erasure span reversed");

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_sym_valid && !o_sym.spans[a].valid |-> o_sym.spans[a] == '0)
    else $error("apz_pstat: span dropped without clearing its slots");

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid4_r && tag4_r.sym_last && span_out[a].valid |->
        span_out[a].first != '0 || span_out[a].last != {tag4_r.beat, LANE_W'(LANES - 1)})
    else $error("apz_pstat: span over the whole symbol kept");
  end
`endif

endmodule
