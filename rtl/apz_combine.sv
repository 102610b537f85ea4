module apz_combine
  import apz_pkg::*;
#(
    parameter int unsigned N_APERTURE  = 4,
    parameter int unsigned SKEW_BEATS  = AP_SKEW_BEATS,
    parameter int unsigned FORCE_BEATS = AP_FORCE_BEATS
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic [N_APERTURE-1:0]                 i_ap_tvalid,
    output logic [N_APERTURE-1:0]                 o_ap_tready,
    input  logic [N_APERTURE-1:0][    BEAT_W-1:0] i_ap_tdata,
    input  logic [N_APERTURE-1:0][AP_TUSER_W-1:0] i_ap_tuser,

    input logic                       i_restart,
    input logic      [N_APERTURE-1:0] i_cfg_enable,
    input ap_delay_t [N_APERTURE-1:0] i_cfg_delay,

    output logic                              o_valid,
    output logic [BEAT_NUM_W-1:0]             o_beat_num,
    output logic [N_APERTURE-1:0][BEAT_W-1:0] o_data,
    output logic [N_APERTURE-1:0][ LANES-1:0] o_erased,
    output logic [N_APERTURE-1:0]             o_absent,

    output logic [N_APERTURE-1:0] o_absent_now,
    output logic [N_APERTURE-1:0] o_ev_late,
    output logic [N_APERTURE-1:0] o_ev_absent,
    output logic [N_APERTURE-1:0] o_ev_absent_run
);

  localparam int unsigned NUM_W = BEAT_NUM_W;
  localparam int unsigned AP_W = (N_APERTURE > 1) ? $clog2(N_APERTURE) : 1;

  typedef logic [NUM_W-1:0] num_t;

  // configuration, taken in reset and at a restart only
  logic      [N_APERTURE-1:0] enable_r;
  ap_delay_t [N_APERTURE-1:0] delay_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      enable_r <= i_cfg_enable;
      delay_r  <= i_cfg_delay;
    end
  end

  assign o_ap_tready = {N_APERTURE{i_rst_n}};

  // restart, carried along with the beats of its cycle
  logic restart1_r;
  logic restart2_r;
  logic restart3_r;
  logic restart4_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restart1_r <= 1'b0;
      restart2_r <= 1'b0;
      restart3_r <= 1'b0;
      restart4_r <= 1'b0;
    end else begin
      restart1_r <= i_restart;
      restart2_r <= restart1_r;
      restart3_r <= restart2_r;
      restart4_r <= restart3_r;
    end
  end

  // lane signals
  logic [N_APERTURE-1:0]                 lane_absent;
  logic [N_APERTURE-1:0]                 lane_absent_now;
  logic [N_APERTURE-1:0]                 lane_absent_run;
  logic [N_APERTURE-1:0]                 present;
  num_t [N_APERTURE-1:0]                 num;
  num_t [N_APERTURE-1:0]                 undelayed;
  num_t [N_APERTURE-1:0]                 define_diff;
  num_t [N_APERTURE-1:0]                 define_undelayed_diff;
  logic [N_APERTURE-1:0]                 ready;
  logic [N_APERTURE-1:0]                 force_leave;

  // first beats after a restart: the earliest number in aperture order defines the timebase
  num_t [N_APERTURE-1:0][N_APERTURE-1:0] pair_diff;
  num_t [N_APERTURE-1:0][N_APERTURE-1:0] pair_undelayed_diff;
  logic                                  seen_r;
  logic                                  define;
  logic [      AP_W-1:0]                 first;
  logic                                  first_valid;

  always_comb begin
    for (int i = 0; i < N_APERTURE; i++) begin
      for (int j = 0; j < N_APERTURE; j++) begin
        pair_diff[i][j] = num[i] - num[j];
        pair_undelayed_diff[i][j] = undelayed[i] - num[j];
      end
    end
    first = '0;
    first_valid = 1'b0;
    for (int j = 0; j < N_APERTURE; j++) begin
      if (present[j] && (!first_valid || pair_diff[j][first][NUM_W-1])) begin
        first = AP_W'(j);
        first_valid = 1'b1;
      end
    end
    for (int i = 0; i < N_APERTURE; i++) begin
      define_diff[i] = pair_diff[i][first];
      define_undelayed_diff[i] = pair_undelayed_diff[i][first];
    end
  end

  assign define = !seen_r && first_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) seen_r <= 1'b0;
    else if (restart1_r) seen_r <= 1'b0;
    else if (first_valid) seen_r <= 1'b1;
  end

  logic define2_r;
  num_t first_num2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) define2_r <= 1'b0;
    else define2_r <= define;
  end

  always_ff @(posedge i_clk) begin
    if (define) first_num2_r <= num[first];
  end

  // next combined number
  logic next_valid_r;
  num_t next_r;
  logic leave_prev_r;
  logic next_valid;
  num_t next_num;
  num_t ref_num;
  logic leave;

  assign next_valid = next_valid_r || define2_r;
  assign next_num = define2_r ? first_num2_r : next_r;
  assign ref_num = next_num;
  assign leave = next_valid && ((&ready) || (|force_leave));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_valid_r <= 1'b0;
      next_r       <= '0;
      leave_prev_r <= 1'b0;
    end else begin
      next_valid_r <= next_valid && !restart2_r;
      next_r       <= leave ? next_num + 1'b1 : next_num;
      leave_prev_r <= leave;
    end
  end

  // apertures
  logic out_leave_r;

  for (genvar a = 0; a < N_APERTURE; a++) begin : g_lane
    apz_combine_lane #(
        .SKEW_BEATS (SKEW_BEATS),
        .FORCE_BEATS(FORCE_BEATS)
    ) u_lane (
        .i_clk                  (i_clk),
        .i_rst_n                (i_rst_n),
        .i_tvalid               (i_ap_tvalid[a]),
        .i_tdata                (i_ap_tdata[a]),
        .i_tuser                (i_ap_tuser[a]),
        .i_enable               (enable_r[a]),
        .i_delay                (delay_r[a]),
        .o_present              (present[a]),
        .o_num                  (num[a]),
        .o_undelayed            (undelayed[a]),
        .i_define               (define),
        .i_define_diff          (define_diff[a]),
        .i_define_undelayed_diff(define_undelayed_diff[a]),
        .i_ref                  (ref_num),
        .i_ref_next             (leave_prev_r && !define2_r),
        .i_next_num             (next_num),
        .i_restart              (restart2_r),
        .o_ready                (ready[a]),
        .o_force                (force_leave[a]),
        .i_leave                (leave),
        .i_out_leave            (out_leave_r),
        .i_out_restart          (restart3_r),
        .i_run_restart          (restart4_r),
        .o_data                 (o_data[a]),
        .o_erased               (o_erased[a]),
        .o_absent               (lane_absent[a]),
        .o_absent_now           (lane_absent_now[a]),
        .o_ev_late              (o_ev_late[a]),
        .o_ev_absent_run        (lane_absent_run[a])
    );
  end

  // output
  num_t out_num_r;
  logic valid_r;
  num_t beat_num_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_leave_r <= 1'b0;
      valid_r     <= 1'b0;
    end else begin
      out_leave_r <= leave;
      valid_r     <= out_leave_r;
    end
  end

  always_ff @(posedge i_clk) begin
    out_num_r <= next_num;
    if (out_leave_r) beat_num_r <= out_num_r;
  end

  // a combined beat on the output in the first reset cycle does not reach the ingest, so it and
  // its absent flags are masked there
  assign o_valid = valid_r && i_rst_n;
  assign o_beat_num = beat_num_r;
  assign o_absent = lane_absent & {N_APERTURE{i_rst_n}};
  assign o_absent_now = lane_absent_now & {N_APERTURE{i_rst_n}};
  assign o_ev_absent = o_absent;
  assign o_ev_absent_run = lane_absent_run & {N_APERTURE{i_rst_n}};

`ifndef SYNTHESIS
  logic check_r;
  logic next_valid_prev_r;
  logic leave_check_r;
  num_t next_prev_r;
  logic out_seen_r;
  num_t out_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_r           <= 1'b0;
      next_valid_prev_r <= 1'b0;
      leave_check_r     <= 1'b0;
      out_seen_r        <= 1'b0;
    end else begin
      check_r           <= !restart2_r;
      next_valid_prev_r <= next_valid;
      leave_check_r     <= leave;
      if (restart4_r) out_seen_r <= 1'b0;
      else if (o_valid) out_seen_r <= 1'b1;
    end
    next_prev_r <= next_num;
    if (o_valid) out_last_r <= o_beat_num;
  end

  a_tready_reset :
  assert property (@(posedge i_clk) i_rst_n || o_ap_tready == '0)
  else $error("apz_combine: input ready in reset");

  a_tready :
  assert property (@(posedge i_clk) !i_rst_n || o_ap_tready == '1)
  else $error("apz_combine: input not ready out of reset");

  a_out_consecutive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_valid && out_seen_r) || o_beat_num == out_last_r + 1'b1)
  else $error("apz_combine: combined beat %0h after %0h", o_beat_num, out_last_r);

  a_next_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(check_r && next_valid_prev_r) ||
        next_num == next_prev_r + NUM_W'(leave_check_r))
  else $error("apz_combine: next number moved from %0h to %0h", next_prev_r, next_num);

  a_define_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(define2_r && next_valid_r))
  else $error("apz_combine: timebase defined twice");

  a_seen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seen_r == (!restart2_r && next_valid))
  else $error("apz_combine: compare and decision stages disagree on the timebase");

  a_leave_defined :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !leave || next_valid)
  else $error("apz_combine: beat left without a timebase");

  a_absent_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid || o_absent == '0)
  else $error("apz_combine: absent flag without a combined beat");
`endif

endmodule
