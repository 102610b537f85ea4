module apz_ingest_corr
  import apz_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // sync order and restart
    input mode_e i_mode,
    input logic  i_clear,
    input logic  i_restart,

    // thresholds of every order
    input mode_thr_t i_acq_thr,
    input mode_thr_t i_lock_thr,

    // beats in
    input logic                                       i_beat_valid,
    input logic      [N_APERTURE_MAX-1:0][BEAT_W-1:0] i_beat_data,
    input logic      [N_APERTURE_MAX-1:0][ LANES-1:0] i_beat_erased,
    input ap_mask_t                                   i_beat_absent,
    input beat_num_t                                  i_beat_num,

    // beats out two cycles later, with the hits of a marker ending at that beat
    output logic                                       o_beat_valid,
    output logic      [N_APERTURE_MAX-1:0][BEAT_W-1:0] o_beat_data,
    output logic      [N_APERTURE_MAX-1:0][ LANES-1:0] o_beat_erased,
    output ap_mask_t                                   o_beat_absent,
    output beat_num_t                                  o_marker_first,
    output logic                                       o_hit_acq,
    output logic                                       o_hit_lock
);

  localparam int unsigned CHAIN_LEN = MARKER_SYMS * 8;
  localparam int unsigned FILL_W = $clog2(CHAIN_LEN + 1);
  localparam int unsigned NO_TAP = LANES;

  // lane tapped at a delay stage for a mode, NO_TAP when the stage has none
  function automatic int unsigned tap_lane(input mode_e mode, input int unsigned stage);
    int unsigned beats_per_symbol;
    int unsigned marker_beats;
    int unsigned slot;
    int unsigned offset;
    beats_per_symbol = mode_beats_per_symbol(mode);
    marker_beats = MARKER_SYMS * beats_per_symbol;
    for (int unsigned j = 0; j < MARKER_SYMS; j++) begin
      slot   = 32'(marker_slot(mode, j));
      offset = j * beats_per_symbol + slot / LANES;
      if (marker_beats - 1 - offset == stage) return slot % LANES;
    end
    return NO_TAP;
  endfunction

  function automatic int unsigned marker_beats_of(input mode_e mode);
    return MARKER_SYMS * mode_beats_per_symbol(mode);
  endfunction

  logic      [         LANES-1:0]                   fired;
  logic      [     CHAIN_LEN-1:0][MARKER_SUM_W-1:0] partial_r;
  logic      [     CHAIN_LEN-1:0][MARKER_SUM_W-1:0] partial_nxt;
  logic      [        FILL_W-1:0]                   fill_r;
  logic      [        FILL_W-1:0]                   fill_nxt;
  logic                                             filled;
  logic                                             valid1_r;
  logic                                             filled1_r;
  logic      [N_APERTURE_MAX-1:0][      BEAT_W-1:0] data1_r;
  logic      [N_APERTURE_MAX-1:0][       LANES-1:0] erased1_r;
  ap_mask_t                                         absent1_r;
  beat_num_t                                        first1_r;
  logic      [  MARKER_SUM_W-1:0]                   acq_thr1_r;
  logic      [  MARKER_SUM_W-1:0]                   lock_thr1_r;
  logic                                             valid2_r;
  logic      [N_APERTURE_MAX-1:0][      BEAT_W-1:0] data2_r;
  logic      [N_APERTURE_MAX-1:0][       LANES-1:0] erased2_r;
  ap_mask_t                                         absent2_r;
  beat_num_t                                        first2_r;
  logic                                             hit_acq2_r;
  logic                                             hit_lock2_r;

  // slots observed with a photon in any aperture
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      fired[lane] = 1'b0;
      for (int a = 0; a < N_APERTURE_MAX; a++) begin
        if (i_beat_data[a][lane*COUNT_W+:COUNT_W] != '0 && !i_beat_erased[a][lane]) begin
          fired[lane] = 1'b1;
        end
      end
    end
  end

  // transposed delay line, the top stage of each order starts from zero
  for (genvar stage = 0; stage < CHAIN_LEN; stage++) begin : g_stage
    localparam int unsigned LANE_M16 = tap_lane(MODE_M16, stage);
    localparam int unsigned LANE_M32 = tap_lane(MODE_M32, stage);
    localparam int unsigned LANE_M64 = tap_lane(MODE_M64, stage);
    localparam int unsigned LANE_M128 = tap_lane(MODE_M128, stage);

    logic                    tap;
    logic [MARKER_SUM_W-1:0] upper;

    always_comb begin
      tap = 1'b0;
      case (i_mode)
        MODE_M16: if (LANE_M16 != NO_TAP) tap = fired[LANE_M16%LANES];
        MODE_M32: if (LANE_M32 != NO_TAP) tap = fired[LANE_M32%LANES];
        MODE_M64: if (LANE_M64 != NO_TAP) tap = fired[LANE_M64%LANES];
        default:  if (LANE_M128 != NO_TAP) tap = fired[LANE_M128%LANES];
      endcase

      if (stage == CHAIN_LEN - 1) upper = '0;
      else if (stage + 1 == marker_beats_of(i_mode)) upper = '0;
      else upper = partial_r[(stage+1)%CHAIN_LEN];

      partial_nxt[stage] = upper + MARKER_SUM_W'(tap);
    end
  end

  // the chain holds stale sums until a whole marker length has been shifted in after a restart
  always_comb begin
    fill_nxt = fill_r;
    if (i_restart && i_beat_valid) fill_nxt = FILL_W'(1);
    else if (i_clear) fill_nxt = '0;
    else if (i_beat_valid && (32'(fill_r) < marker_beats_of(i_mode))) fill_nxt = fill_r + 1'b1;
    filled = (32'(fill_nxt) >= marker_beats_of(i_mode));
  end

  // chain without reset, masked by the fill count until rewritten
  always_ff @(posedge i_clk) begin
    if (i_beat_valid) begin
      partial_r <= partial_nxt;
      data1_r   <= i_beat_data;
      erased1_r <= i_beat_erased;
      absent1_r <= i_beat_absent;
    end
  end

  // number of the first beat of a marker that would end at this beat
  always_ff @(posedge i_clk) begin
    if (i_beat_valid) first1_r <= i_beat_num - BEAT_NUM_W'(marker_beats_of(i_mode) - 1);
  end

  // thresholds of the order summed into this beat, picked a stage ahead of the compare so that
  // the mode select stays off the compare path
  always_ff @(posedge i_clk) begin
    if (i_beat_valid) begin
      acq_thr1_r  <= i_acq_thr[i_mode];
      lock_thr1_r <= i_lock_thr[i_mode];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r <= '0;
      valid1_r <= 1'b0;
      filled1_r <= 1'b0;
    end else begin
      fill_r <= fill_nxt;
      valid1_r <= i_beat_valid;
      filled1_r <= filled;
    end
  end

  // threshold compare
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid2_r <= 1'b0;
      hit_acq2_r <= 1'b0;
      hit_lock2_r <= 1'b0;
    end else begin
      valid2_r <= valid1_r;
      hit_acq2_r <= valid1_r && filled1_r && !i_clear && (partial_r[0] >= acq_thr1_r);
      hit_lock2_r <= valid1_r && filled1_r && !i_clear && (partial_r[0] >= lock_thr1_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid1_r) begin
      data2_r   <= data1_r;
      erased2_r <= erased1_r;
      absent2_r <= absent1_r;
      first2_r  <= first1_r;
    end
  end

  assign o_beat_valid = valid2_r;
  assign o_beat_data = data2_r;
  assign o_beat_erased = erased2_r;
  assign o_beat_absent = absent2_r;
  assign o_marker_first = first2_r;
  assign o_hit_acq = hit_acq2_r;
  assign o_hit_lock = hit_lock2_r;

  if (!PARAMS_OK) begin : g_params
    $error("apz_ingest_corr: build parameters out of range");
  end

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(fill_r) <= CHAIN_LEN)
  else $error("apz_ingest_corr: fill count out of range");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_hit_acq || o_hit_lock) |-> o_beat_valid)
  else $error("apz_ingest_corr: hit without a beat");

  // chain sum bound
  logic sum_over;
  assign sum_over = valid1_r && filled1_r && (32'(partial_r[0]) > MARKER_SYMS);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !sum_over)
  else $error("apz_ingest_corr: metric above the marker length");
`endif

endmodule
