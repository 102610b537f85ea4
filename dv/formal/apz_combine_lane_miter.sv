module apz_combine_lane_miter
  import apz_pkg::*;
  import apz_ram_pkg::*;
#(
    parameter int unsigned SKEW_BEATS  = AP_SKEW_BEATS,
    parameter int unsigned FORCE_BEATS = AP_FORCE_BEATS,
    parameter bit          STATE_LEMMA = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                       i_tvalid,
    input logic      [    BEAT_W-1:0] i_tdata,
    input logic      [AP_TUSER_W-1:0] i_tuser,
    input logic                       i_enable,
    input ap_delay_t                  i_delay,

    input logic                  i_define,
    input logic [BEAT_NUM_W-1:0] i_define_diff,
    input logic [BEAT_NUM_W-1:0] i_define_undelayed_diff,
    input logic [BEAT_NUM_W-1:0] i_ref,

    input logic                  i_ref_next,
    input logic [BEAT_NUM_W-1:0] i_next_num,
    input logic                  i_restart,
    input logic                  i_leave,

    input logic i_out_leave,
    input logic i_out_restart,
    input logic i_run_restart
);

  localparam int unsigned ENTRY_W = BEAT_W + LANES;
  localparam bit TILED = regfile_tiled(ENTRY_W, SKEW_BEATS);
  localparam int unsigned KIND = regfile_kind(ENTRY_W, SKEW_BEATS);
  localparam int unsigned ROWS = regfile_rows(ENTRY_W, SKEW_BEATS, KIND);
  localparam int unsigned COLS = regfile_cols(ENTRY_W, KIND);
  localparam int unsigned MACRO_DEPTH = REGFILE_DEPTH[KIND];

  // outputs of both copies
  typedef struct packed {
    logic                  present;
    logic [BEAT_NUM_W-1:0] num;
    logic [BEAT_NUM_W-1:0] undelayed;
    logic                  ready;
    logic                  force_;
    logic [BEAT_W-1:0]     data;
    logic [LANES-1:0]      erased;
    logic                  absent;
    logic                  absent_now;
    logic                  ev_late;
    logic                  ev_absent_run;
  } ports_t;

  ports_t original;
  ports_t mutant;

  apz_combine_lane #(
      .SKEW_BEATS (SKEW_BEATS),
      .FORCE_BEATS(FORCE_BEATS)
  ) u_original (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_tvalid               (i_tvalid),
      .i_tdata                (i_tdata),
      .i_tuser                (i_tuser),
      .i_enable               (i_enable),
      .i_delay                (i_delay),
      .o_present              (original.present),
      .o_num                  (original.num),
      .o_undelayed            (original.undelayed),
      .i_define               (i_define),
      .i_define_diff          (i_define_diff),
      .i_define_undelayed_diff(i_define_undelayed_diff),
      .i_ref                  (i_ref),
      .i_ref_next             (i_ref_next),
      .i_next_num             (i_next_num),
      .i_restart              (i_restart),
      .o_ready                (original.ready),
      .o_force                (original.force_),
      .i_leave                (i_leave),
      .i_out_leave            (i_out_leave),
      .i_out_restart          (i_out_restart),
      .i_run_restart          (i_run_restart),
      .o_data                 (original.data),
      .o_erased               (original.erased),
      .o_absent               (original.absent),
      .o_absent_now           (original.absent_now),
      .o_ev_late              (original.ev_late),
      .o_ev_absent_run        (original.ev_absent_run)
  );

  apz_combine_lane_mutant #(
      .SKEW_BEATS (SKEW_BEATS),
      .FORCE_BEATS(FORCE_BEATS)
  ) u_mutant (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_tvalid               (i_tvalid),
      .i_tdata                (i_tdata),
      .i_tuser                (i_tuser),
      .i_enable               (i_enable),
      .i_delay                (i_delay),
      .o_present              (mutant.present),
      .o_num                  (mutant.num),
      .o_undelayed            (mutant.undelayed),
      .i_define               (i_define),
      .i_define_diff          (i_define_diff),
      .i_define_undelayed_diff(i_define_undelayed_diff),
      .i_ref                  (i_ref),
      .i_ref_next             (i_ref_next),
      .i_next_num             (i_next_num),
      .i_restart              (i_restart),
      .o_ready                (mutant.ready),
      .o_force                (mutant.force_),
      .i_leave                (i_leave),
      .i_out_leave            (i_out_leave),
      .i_out_restart          (i_out_restart),
      .i_run_restart          (i_run_restart),
      .o_data                 (mutant.data),
      .o_erased               (mutant.erased),
      .o_absent               (mutant.absent),
      .o_absent_now           (mutant.absent_now),
      .o_ev_late              (mutant.ev_late),
      .o_ev_absent_run        (mutant.ev_absent_run)
  );

  // reset in the first cycle, free after it
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  always_comb begin
    if (first_r) assume (!i_rst_n);
  end

  // one power-up state for both copies
  // a mutant changes the logic and not the chip it runs on, so every register of the lane and its
  // buffer starts equal in both; a register left out here can only add failing traces
  logic same_lane;
  logic same_buffer;
  logic same_took;

  assign same_took = (u_original.took_r == u_mutant.took_r);

  always_comb begin
    same_lane = 1'b1;
    if (u_original.present1_r != u_mutant.present1_r) same_lane = 1'b0;
    if (u_original.num1_r != u_mutant.num1_r) same_lane = 1'b0;
    if (u_original.undelayed1_r != u_mutant.undelayed1_r) same_lane = 1'b0;
    if (u_original.entry1_r != u_mutant.entry1_r) same_lane = 1'b0;
    if (u_original.enable1_r != u_mutant.enable1_r) same_lane = 1'b0;
    if (u_original.shift1_r != u_mutant.shift1_r) same_lane = 1'b0;
    if (u_original.present2_r != u_mutant.present2_r) same_lane = 1'b0;
    if (u_original.num2_r != u_mutant.num2_r) same_lane = 1'b0;
    if (u_original.entry2_r != u_mutant.entry2_r) same_lane = 1'b0;
    if (u_original.enable2_r != u_mutant.enable2_r) same_lane = 1'b0;
    if (u_original.shift2_r != u_mutant.shift2_r) same_lane = 1'b0;
    if (u_original.diff0_r != u_mutant.diff0_r) same_lane = 1'b0;
    if (u_original.diff1_r != u_mutant.diff1_r) same_lane = 1'b0;
    if (u_original.undelayed_diff0_r != u_mutant.undelayed_diff0_r) same_lane = 1'b0;
    if (u_original.undelayed_diff1_r != u_mutant.undelayed_diff1_r) same_lane = 1'b0;
    if (u_original.offset0_r != u_mutant.offset0_r) same_lane = 1'b0;
    if (u_original.offset1_r != u_mutant.offset1_r) same_lane = 1'b0;
    if (u_original.after_last_r != u_mutant.after_last_r) same_lane = 1'b0;
    if (u_original.after_prev_r != u_mutant.after_prev_r) same_lane = 1'b0;
    if (u_original.valid_r != u_mutant.valid_r) same_lane = 1'b0;
    if (u_original.last_valid_r != u_mutant.last_valid_r) same_lane = 1'b0;
    if (u_original.last_r != u_mutant.last_r) same_lane = 1'b0;
    if (u_original.lead_r != u_mutant.lead_r) same_lane = 1'b0;
    if (u_original.undelayed_lead_r != u_mutant.undelayed_lead_r) same_lane = 1'b0;
    if (u_original.late3_r != u_mutant.late3_r) same_lane = 1'b0;
    if (u_original.late4_r != u_mutant.late4_r) same_lane = 1'b0;
    if (u_original.out_present_r != u_mutant.out_present_r) same_lane = 1'b0;
    if (u_original.out_bypass_r != u_mutant.out_bypass_r) same_lane = 1'b0;
    if (u_original.bypass_r != u_mutant.bypass_r) same_lane = 1'b0;
    if (u_original.enable3_r != u_mutant.enable3_r) same_lane = 1'b0;
    if (u_original.shift3_r != u_mutant.shift3_r) same_lane = 1'b0;
    if (u_original.prev_present_r != u_mutant.prev_present_r) same_lane = 1'b0;
    if (u_original.prev_r != u_mutant.prev_r) same_lane = 1'b0;
    if (u_original.run_r != u_mutant.run_r) same_lane = 1'b0;
    if (u_original.data_r != u_mutant.data_r) same_lane = 1'b0;
    if (u_original.erased_r != u_mutant.erased_r) same_lane = 1'b0;
    if (u_original.absent_r != u_mutant.absent_r) same_lane = 1'b0;
    if (u_original.absent_now_r != u_mutant.absent_now_r) same_lane = 1'b0;
    if (u_original.absent_run_r != u_mutant.absent_run_r) same_lane = 1'b0;
  end

  if (TILED) begin : g_tiled
    logic [ROWS-1:0][COLS-1:0] same_tile;

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        always_comb begin
          same_tile[r][c] = (u_original.u_buffer.g_macros.u_tiles.g_row[r].g_col[c].rdata_r ==
                             u_mutant.u_buffer.g_macros.u_tiles.g_row[r].g_col[c].rdata_r);
          for (int w = 0; w < MACRO_DEPTH; w++) begin
            if (u_original.u_buffer.g_macros.u_tiles.g_row[r].g_col[c].mem_r[w] !=
                u_mutant.u_buffer.g_macros.u_tiles.g_row[r].g_col[c].mem_r[w]) begin
              same_tile[r][c] = 1'b0;
            end
          end
        end
      end
    end

    assign same_buffer = (same_tile == '1) &&
        (u_original.u_buffer.g_macros.u_tiles.rd_r == u_mutant.u_buffer.g_macros.u_tiles.rd_r) &&
        (u_original.u_buffer.g_macros.u_tiles.tile_r ==
         u_mutant.u_buffer.g_macros.u_tiles.tile_r) &&
        (u_original.u_buffer.g_macros.u_tiles.lane_r ==
         u_mutant.u_buffer.g_macros.u_tiles.lane_r) &&
        (u_original.u_buffer.g_macros.u_tiles.hold_r == u_mutant.u_buffer.g_macros.u_tiles.hold_r);
  end else begin : g_flops
    always_comb begin
      same_buffer = (u_original.u_buffer.g_flops.rdata_r == u_mutant.u_buffer.g_flops.rdata_r);
      for (int e = 0; e < SKEW_BEATS; e++) begin
        if (u_original.u_buffer.g_flops.mem_r[e] != u_mutant.u_buffer.g_flops.mem_r[e]) begin
          same_buffer = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (first_r) assume (same_lane && same_buffer && same_took);
  end

  // state lemma, the induction strengthening
  // the copies agree in every register but took_r, which only take reads and only while
  // last_valid_r is set; it is left out of the runs that must show a differing output
  if (STATE_LEMMA) begin : g_lemma
    always_comb begin
      assert (same_lane);
      assert (same_buffer);
      assert (!u_original.last_valid_r || same_took);
    end
  end

  // every output in every cycle
  always_comb begin
    assert (original.present == mutant.present);
    assert (original.num == mutant.num);
    assert (original.undelayed == mutant.undelayed);
    assert (original.ready == mutant.ready);
    assert (original.force_ == mutant.force_);
    assert (original.data == mutant.data);
    assert (original.erased == mutant.erased);
    assert (original.absent == mutant.absent);
    assert (original.absent_now == mutant.absent_now);
    assert (original.ev_late == mutant.ev_late);
    assert (original.ev_absent_run == mutant.ev_absent_run);
  end

endmodule
