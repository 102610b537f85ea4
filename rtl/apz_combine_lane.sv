module apz_combine_lane
  import apz_pkg::*;
#(
    parameter int unsigned SKEW_BEATS  = AP_SKEW_BEATS,
    parameter int unsigned FORCE_BEATS = AP_FORCE_BEATS
) (
    input logic i_clk,
    input logic i_rst_n,

    // aperture input and its configuration
    input logic                       i_tvalid,
    input logic      [    BEAT_W-1:0] i_tdata,
    input logic      [AP_TUSER_W-1:0] i_tuser,
    input logic                       i_enable,
    input ap_delay_t                  i_delay,

    // compare stage
    output logic                  o_present,
    output logic [BEAT_NUM_W-1:0] o_num,
    output logic [BEAT_NUM_W-1:0] o_undelayed,
    input  logic                  i_define,
    input  logic [BEAT_NUM_W-1:0] i_define_diff,
    input  logic [BEAT_NUM_W-1:0] i_define_undelayed_diff,
    input  logic [BEAT_NUM_W-1:0] i_ref,

    // decision stage
    input  logic                  i_ref_next,
    input  logic [BEAT_NUM_W-1:0] i_next_num,
    input  logic                  i_restart,
    output logic                  o_ready,
    output logic                  o_force,
    input  logic                  i_leave,

    // output stage
    input  logic              i_out_leave,
    input  logic              i_out_restart,
    input  logic              i_run_restart,
    output logic [BEAT_W-1:0] o_data,
    output logic [ LANES-1:0] o_erased,
    output logic              o_absent,
    output logic              o_absent_now,
    output logic              o_ev_late,
    output logic              o_ev_absent_run
);

  localparam int unsigned NUM_W = BEAT_NUM_W;
  localparam int unsigned IDX_W = $clog2(SKEW_BEATS);
  localparam int unsigned FORCE_BIT = $clog2(FORCE_BEATS);
  localparam int unsigned SHIFT_W = $clog2(LANES);
  localparam int unsigned ENTRY_W = BEAT_W + LANES;
  localparam int unsigned RUN_W = $clog2(AP_ABSENT_RUN + 1);

  typedef logic [NUM_W-1:0] num_t;
  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [SHIFT_W-1:0] shift_t;

  // skew-buffer entry: erasure mask above the counts, lanes already moved by the lane delay
  typedef struct packed {
    logic [LANES-1:0]  erased;
    logic [BEAT_W-1:0] data;
  } entry_t;

  // distance of a beat from a reference, as the decision stage reads it: the window and the order
  // from the delayed number, the force from the undelayed one
  typedef struct packed {
    logic equal;
    logic window;
    logic ahead;
    logic forced;
  } offset_t;

  localparam entry_t MISSING = '{erased: '1, data: '0};

  function automatic logic is_ahead(input num_t diff);
    return !diff[NUM_W-1] && (diff != '0);
  endfunction

  function automatic logic is_forced(input num_t diff);
    return !diff[NUM_W-1] && (diff[NUM_W-2:FORCE_BIT] != '0);
  endfunction

  function automatic offset_t classify(input num_t diff, input num_t undelayed_diff);
    offset_t offset;
    offset.equal  = (diff == '0);
    offset.window = (diff[NUM_W-1:IDX_W] == '0);
    offset.ahead  = is_ahead(diff);
    offset.forced = is_forced(undelayed_diff);
    return offset;
  endfunction

  // lane l of the combined beat is lane l - shift of the beat, or of the beat before it
  function automatic entry_t rotate(input logic [BEAT_W-1:0] data, input logic [LANES-1:0] erased,
                                    input shift_t shift);
    entry_t entry;
    shift_t src;
    for (int l = 0; l < LANES; l++) begin
      src = shift_t'(l) - shift;
      entry.data[l*COUNT_W+:COUNT_W] = data[src*COUNT_W+:COUNT_W];
      entry.erased[l] = erased[src];
    end
    return entry;
  endfunction

  // input stage
  logic   present1_r;
  num_t   num1_r;
  num_t   undelayed1_r;
  entry_t entry1_r;
  logic   enable1_r;
  shift_t shift1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) present1_r <= 1'b0;
    else present1_r <= i_tvalid && i_enable;
  end

  always_ff @(posedge i_clk) begin
    num1_r    <= i_tuser[AP_TUSER_W-1-:NUM_W] + NUM_W'(i_delay[AP_DELAY_W-1:SHIFT_W]);
    undelayed1_r   <= i_tuser[AP_TUSER_W-1-:NUM_W];
    entry1_r  <= rotate(i_tdata, i_tuser[LANES-1:0], i_delay[SHIFT_W-1:0]);
    enable1_r <= i_enable;
    shift1_r  <= i_delay[SHIFT_W-1:0];
  end

  assign o_present = present1_r;
  assign o_num = num1_r;
  assign o_undelayed = undelayed1_r;

  // compare stage
  // both distances from the reference are kept, because the decision stage may move the
  // reference by one while this beat waits for it
  num_t last_r;
  num_t num2_r;
  num_t diff0;
  num_t diff1;
  num_t undelayed_diff0;
  num_t undelayed_diff1;

  logic present2_r;
  entry_t entry2_r;
  logic enable2_r;
  shift_t shift2_r;
  num_t diff0_r;
  num_t diff1_r;
  num_t undelayed_diff0_r;
  num_t undelayed_diff1_r;
  offset_t offset0_r;
  offset_t offset1_r;
  logic after_last_r;
  logic after_prev_r;

  assign diff0 = i_define ? i_define_diff : num1_r - i_ref;
  assign diff1 = num1_r + ~i_ref;
  assign undelayed_diff0 = i_define ? i_define_undelayed_diff : undelayed1_r - i_ref;
  assign undelayed_diff1 = undelayed1_r + ~i_ref;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) present2_r <= 1'b0;
    else present2_r <= present1_r;
  end

  always_ff @(posedge i_clk) begin
    num2_r            <= num1_r;
    entry2_r          <= entry1_r;
    enable2_r         <= enable1_r;
    shift2_r          <= shift1_r;
    diff0_r           <= diff0;
    diff1_r           <= diff1;
    undelayed_diff0_r <= undelayed_diff0;
    undelayed_diff1_r <= undelayed_diff1;
    offset0_r         <= classify(diff0, undelayed_diff0);
    offset1_r         <= classify(diff1, undelayed_diff1);
    after_last_r      <= is_ahead(num1_r - last_r);
    after_prev_r      <= is_ahead(num1_r - num2_r);
  end

  // decision stage
  logic    [SKEW_BEATS-1:0] valid_r;
  logic    [SKEW_BEATS-1:0] valid_nxt;
  logic                     last_valid_r;
  logic                     last_valid_nxt;
  num_t                     last_nxt;
  num_t                     lead_r;
  num_t                     lead_nxt;
  num_t                     undelayed_lead_r;
  num_t                     undelayed_lead_nxt;
  logic                     took_r;

  num_t                     diff;
  num_t                     undelayed_diff;
  offset_t                  offset;
  logic                     after_last;
  logic                     take;
  logic                     duplicate;
  logic                     store;
  logic                     late;
  idx_t                     store_idx;
  idx_t                     next_idx;
  logic                     next_held;
  logic                     next_stored;
  logic                     last_valid;
  logic                     lead_ahead;
  logic                     lead_forced;
  num_t                     lead_base;
  num_t                     undelayed_lead_base;

  assign diff = i_ref_next ? diff1_r : diff0_r;
  assign undelayed_diff = i_ref_next ? undelayed_diff1_r : undelayed_diff0_r;
  assign offset = i_ref_next ? offset1_r : offset0_r;
  assign after_last = took_r ? after_prev_r : after_last_r;
  assign take = present2_r && (!last_valid_r || after_last);
  assign store_idx = idx_t'(num2_r);
  assign next_idx = idx_t'(i_next_num);
  assign duplicate = valid_r[store_idx];
  assign store = take && offset.window && !duplicate;
  assign late = present2_r && !store;
  assign next_held = valid_r[next_idx];
  assign next_stored = next_held || (store && offset.equal);

  // the leads are the distances of the last delayed and undelayed numbers from the next combined
  // number
  assign last_valid = last_valid_r || take;
  assign lead_ahead = take ? offset.ahead : is_ahead(lead_r);
  assign lead_forced = take ? offset.forced : is_forced(undelayed_lead_r);
  assign lead_base = take ? diff : lead_r;
  assign undelayed_lead_base = take ? undelayed_diff : undelayed_lead_r;

  assign o_ready = !enable2_r || next_stored || (last_valid && lead_ahead);
  assign o_force = enable2_r && last_valid && lead_forced;

  always_comb begin
    valid_nxt = valid_r;
    if (store) valid_nxt[store_idx] = 1'b1;
    if (i_leave) valid_nxt[next_idx] = 1'b0;
    last_valid_nxt = last_valid;
    last_nxt = take ? num2_r : last_r;
    lead_nxt = i_leave ? lead_base - 1'b1 : lead_base;
    undelayed_lead_nxt = i_leave ? undelayed_lead_base - 1'b1 : undelayed_lead_base;
    if (i_restart) begin
      valid_nxt      = '0;
      last_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r      <= '0;
      last_valid_r <= 1'b0;
      took_r       <= 1'b0;
    end else begin
      valid_r      <= valid_nxt;
      last_valid_r <= last_valid_nxt;
      took_r       <= take && !i_restart;
    end
  end

  always_ff @(posedge i_clk) begin
    last_r           <= last_nxt;
    lead_r           <= lead_nxt;
    undelayed_lead_r <= undelayed_lead_nxt;
  end

  // skew buffer
  // the beat that completes the next number in its own cycle goes past the buffer, because its
  // write and the read of the leaving entry meet on one address
  entry_t ram_rdata;

  apz_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(SKEW_BEATS)
  ) u_buffer (
      .i_clk  (i_clk),
      .i_re   (i_leave && next_held),
      .i_raddr(next_idx),
      .o_rdata(ram_rdata),
      .i_we   (store),
      .i_waddr(store_idx),
      .i_wdata(entry2_r),
      .i_wmask('1)
  );

  logic   out_present_r;
  logic   out_bypass_r;
  entry_t bypass_r;
  logic   enable3_r;
  shift_t shift3_r;
  logic   late3_r;
  logic   late4_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late3_r <= 1'b0;
      late4_r <= 1'b0;
    end else begin
      late3_r <= late;
      late4_r <= late3_r;
    end
  end

  always_ff @(posedge i_clk) begin
    out_present_r <= next_stored;
    out_bypass_r  <= !next_held;
    enable3_r     <= enable2_r;
    shift3_r      <= shift2_r;
    if (store && offset.equal) bypass_r <= entry2_r;
  end

  assign o_ev_late = late4_r;

  // output stage
  entry_t              current;
  entry_t              combined;
  logic                prev_present_r;
  entry_t              prev_r;
  logic                absent;
  logic                absent_now_base;
  logic   [ RUN_W-1:0] run_r;
  logic   [ RUN_W-1:0] run_base;

  logic   [BEAT_W-1:0] data_r;
  logic   [ LANES-1:0] erased_r;
  logic                absent_r;
  logic                absent_now_r;
  logic                absent_run_r;

  always_comb begin
    current = MISSING;
    if (out_present_r) current = out_bypass_r ? bypass_r : ram_rdata;
    combined = current;
    for (int l = 0; l < LANES; l++) begin
      if (shift_t'(l) < shift3_r) begin
        combined.data[l*COUNT_W+:COUNT_W] = prev_present_r ? prev_r.data[l*COUNT_W+:COUNT_W] : '0;
        combined.erased[l] = !prev_present_r || prev_r.erased[l];
      end
    end
    if (!enable3_r) combined = MISSING;
  end

  assign absent = enable3_r && !out_present_r;
  assign absent_now_base = i_run_restart ? 1'b0 : absent_now_r;
  assign run_base = i_run_restart ? '0 : run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_present_r <= 1'b0;
      absent_r       <= 1'b0;
      absent_now_r   <= 1'b0;
      absent_run_r   <= 1'b0;
      run_r          <= '0;
    end else begin
      if (i_out_restart) prev_present_r <= 1'b0;
      else if (i_out_leave) prev_present_r <= out_present_r;
      absent_r     <= i_out_leave && absent;
      absent_now_r <= i_out_leave ? absent : absent_now_base;
      absent_run_r <= i_out_leave && absent && (run_base == RUN_W'(AP_ABSENT_RUN - 1));
      if (!i_out_leave) run_r <= run_base;
      else if (!absent) run_r <= '0;
      else if (run_base != RUN_W'(AP_ABSENT_RUN)) run_r <= run_base + 1'b1;
      else run_r <= run_base;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_out_leave) begin
      data_r   <= combined.data;
      erased_r <= combined.erased;
    end
    if (i_out_leave && out_present_r) prev_r <= current;
  end

  assign o_data = data_r;
  assign o_erased = erased_r;
  assign o_absent = absent_r;
  assign o_absent_now = absent_now_r;
  assign o_ev_absent_run = absent_run_r;

`ifndef SYNTHESIS
  // numbers of the stored beats and undelayed numbers, for the checks only
  num_t [SKEW_BEATS-1:0] shadow_r;
  num_t                  undelayed2_r;
  num_t                  last_undelayed_r;
  logic                  pace;

  always_ff @(posedge i_clk) begin
    if (store) shadow_r[store_idx] <= num2_r;
    undelayed2_r <= undelayed1_r;
    if (take) last_undelayed_r <= undelayed2_r;
  end

  // a beat that follows the last one by exactly one number, while the undelayed lead is under the
  // force distance and the aperture is at most one number behind
  assign pace = take && last_valid_r && num2_r == last_r + 1'b1 && !is_forced(
      undelayed_lead_r
  ) && (!lead_r[NUM_W-1] || lead_r == '1);

  a_store_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(take && offset.window && duplicate) || shadow_r[store_idx] == num2_r)
  else
    $error(
        "apz_combine_lane: beat %0h meets entry %0d of number %0h",
        num2_r,
        store_idx,
        shadow_r[store_idx]
    );

  a_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(pace && num_t'(num2_r - undelayed2_r) < num_t'(FORCE_BEATS)) || offset.window)
  else
    $error(
        "apz_combine_lane: beat %0h in pace beyond the buffer at delay %0d",
        num2_r,
        num_t'(num2_r - undelayed2_r)
    );

  a_pace :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !pace || !is_forced(undelayed_lead_nxt))
  else $error("apz_combine_lane: beat %0h in pace leaves the undelayed lead forced", num2_r);

  a_read_number :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_leave && next_held) || shadow_r[next_idx] == i_next_num)
  else $error("apz_combine_lane: entry %0d leaves as number %0h", next_idx, i_next_num);

  a_bypass_number :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(store && offset.equal) || num2_r == i_next_num)
  else $error("apz_combine_lane: beat %0h passes the buffer as number %0h", num2_r, i_next_num);

  a_held_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !next_held || !(store && offset.equal))
  else $error("apz_combine_lane: next number both held and arriving");

  a_lead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !last_valid_r || lead_r == last_r - i_next_num)
  else $error("apz_combine_lane: lead disagrees with the last number");

  a_undelayed_lead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !last_valid_r || undelayed_lead_r == last_undelayed_r - i_next_num)
  else $error("apz_combine_lane: undelayed lead disagrees with the last undelayed number");

  a_disabled_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    enable2_r || (!present2_r && valid_r == '0 && !last_valid_r))
  else $error("apz_combine_lane: disabled aperture holds beats");

  for (genvar e = 0; e < SKEW_BEATS; e++) begin : g_entry
    a_window :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !valid_r[e] || (idx_t'(shadow_r[e]) == idx_t'(e) &&
                      num_t'(shadow_r[e] - i_next_num) < num_t'(SKEW_BEATS)))
    else $error("apz_combine_lane: entry %0d holds number %0h outside the window", e, shadow_r[e]);
  end
`endif

endmodule
