module apz_encoder_coder
  import apz_pkg::*;
#(
    parameter  int unsigned QUEUE_CW = 5,
    localparam int unsigned BANKS    = ENC_BANKS,
    localparam int unsigned ROW_AW   = ENC_ROW_AW,
    localparam int unsigned BIT_AW   = ENC_BIT_AW
) (
    input logic i_clk,
    input logic i_rst_n,

    // info bits, oldest in head bit 2
    input  logic [         2:0] i_bits_head,
    input  logic [QUEUE_CW-1:0] i_bits_count,
    output logic [         1:0] o_bits_pop,

    // current frame
    input  logic  i_frame_valid,
    input  rate_e i_frame_rate,
    input  logic  i_frame_end,
    output logic  o_frame_done,

    // interleave buffer writes, lane j to bank j
    input  logic                         i_wr_free,
    output logic                         o_wr_valid,
    output logic [BANKS-1:0][ROW_AW-1:0] o_wr_row,
    output logic [BANKS-1:0][BIT_AW-1:0] o_wr_bit,
    output logic [BANKS-1:0]             o_wr_data
);

  localparam int unsigned ENTRIES = N_CODED / BANKS;
  localparam int unsigned ENTRY_W = ROW_AW + BIT_AW;
  localparam int unsigned CYCLES = N_CODED / BANKS;
  localparam int unsigned CYCLE_W = $clog2(CYCLES);
  localparam int unsigned PHASES = 3;

  typedef logic [ENTRY_W-1:0] entry_t;

  function automatic int unsigned qpp(input int unsigned x);
    return (QPP_F1 * x + QPP_F2 * x * x) % N_CODED;
  endfunction

  // bank entry of pi(j) and its first increment, in units of one bank entry
  function automatic logic [BANKS-1:0][ENTRY_W-1:0] entry_init();
    logic [BANKS-1:0][ENTRY_W-1:0] entries;
    for (int j = 0; j < BANKS; j++) entries[j] = ENTRY_W'(qpp(j) / BANKS);
    return entries;
  endfunction

  function automatic logic [BANKS-1:0][ENTRY_W-1:0] delta_init();
    logic [BANKS-1:0][ENTRY_W-1:0] deltas;
    for (int j = 0; j < BANKS; j++) begin
      deltas[j] = ENTRY_W'(((qpp(j + BANKS) + N_CODED - qpp(j)) % N_CODED) / BANKS);
    end
    return deltas;
  endfunction

  localparam logic [BANKS-1:0][ENTRY_W-1:0] ENTRY_INIT = entry_init();
  localparam logic [BANKS-1:0][ENTRY_W-1:0] DELTA_INIT = delta_init();
  localparam entry_t DELTA_STEP = ENTRY_W'((2 * QPP_F2 * BANKS) % ENTRIES);

  function automatic entry_t entry_add(input entry_t a, input entry_t b);
    logic [ENTRY_W:0] sum;
    logic [ENTRY_W:0] wrapped;
    sum = {1'b0, a} + {1'b0, b};
    wrapped = sum - (ENTRY_W + 1)'(ENTRIES);
    return wrapped[ENTRY_W] ? sum[ENTRY_W-1:0] : wrapped[ENTRY_W-1:0];
  endfunction

  coder_state_e               state_r;
  logic         [CYCLE_W-1:0] cycle_r;
  logic         [        1:0] phase_r;
  logic                       leftover_r;
  logic                       prev1_r;
  logic                       prev2_r;
  entry_t       [  BANKS-1:0] entry_r;
  entry_t       [  BANKS-1:0] delta_r;

  logic                       three_steps;
  logic                       go;
  logic                       last_cycle;
  logic                       u_a;
  logic                       u_b;
  logic                       u_c;
  logic                       c0_a;
  logic                       c1_a;
  logic                       c0_b;
  logic                       c1_b;
  logic                       c0_c;
  logic                       c1_c;
  logic         [  BANKS-1:0] lane_bit;
  logic                       leftover_nxt;

  // (5,7) steps and puncturing
  always_comb begin
    three_steps = (i_frame_rate == RATE_2_3) && (phase_r != 2'd1);
    go = (state_r == CODER_RUN) && (i_bits_count >= (three_steps ? QUEUE_CW'(3) : QUEUE_CW'(2)));
    last_cycle = (cycle_r == CYCLE_W'(CYCLES - 1));
    o_bits_pop = go ? (three_steps ? 2'd3 : 2'd2) : 2'd0;

    u_a = i_bits_head[2];
    u_b = i_bits_head[1];
    u_c = i_bits_head[0];
    c0_a = u_a ^ prev2_r;
    c1_a = u_a ^ prev1_r ^ prev2_r;
    c0_b = u_b ^ prev1_r;
    c1_b = u_b ^ u_a ^ prev1_r;
    c0_c = u_c ^ u_a;
    c1_c = u_c ^ u_b ^ u_a;

    leftover_nxt = 1'b0;
    if (i_frame_rate == RATE_1_2) begin
      lane_bit = {c1_b, c0_b, c1_a, c0_a};
    end else begin
      case (phase_r)
        2'd0: begin
          lane_bit = {c0_c, c1_b, c1_a, c0_a};
          leftover_nxt = c1_c;
        end
        2'd1: lane_bit = {c1_b, c0_b, c1_a, leftover_r};
        default: lane_bit = {c1_c, c1_b, c0_b, c1_a};
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= CODER_IDLE;
      cycle_r <= '0;
      phase_r <= '0;
      leftover_r <= 1'b0;
      prev1_r <= 1'b0;
      prev2_r <= 1'b0;
      entry_r <= ENTRY_INIT;
      delta_r <= DELTA_INIT;
    end else begin
      case (state_r)
        CODER_IDLE: begin
          cycle_r <= '0;
          phase_r <= '0;
          leftover_r <= 1'b0;
          prev1_r <= 1'b0;
          prev2_r <= 1'b0;
          entry_r <= ENTRY_INIT;
          delta_r <= DELTA_INIT;
          if (i_frame_valid && i_wr_free) state_r <= CODER_RUN;
        end
        CODER_RUN: begin
          if (go) begin
            cycle_r <= cycle_r + CYCLE_W'(1);
            if (i_frame_rate == RATE_2_3) begin
              phase_r <= (phase_r == 2'(PHASES - 1)) ? 2'd0 : phase_r + 2'd1;
            end
            leftover_r <= leftover_nxt;
            prev1_r <= three_steps ? u_c : u_b;
            prev2_r <= three_steps ? u_b : u_a;
            for (int j = 0; j < BANKS; j++) begin
              entry_r[j] <= entry_add(entry_r[j], delta_r[j]);
              delta_r[j] <= entry_add(delta_r[j], DELTA_STEP);
            end
            if (last_cycle) state_r <= CODER_END;
          end
        end
        default: begin
          if (i_frame_end) state_r <= CODER_IDLE;
        end
      endcase
    end
  end

  assign o_frame_done = (state_r == CODER_END) && i_frame_end;

  logic wr_valid_r;

  // bank writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
    end else begin
      wr_valid_r <= go;
    end
  end

  assign o_wr_valid = wr_valid_r;

  logic [BANKS-1:0][BIT_AW-1:0] wr_bit_r;
  logic [BANKS-1:0] wr_data_r;
  logic [BANKS-1:0][ROW_AW-1:0] wr_row_r;

  always_ff @(posedge i_clk) begin
    if (go) begin
      for (int j = 0; j < BANKS; j++) begin
        wr_row_r[j] <= entry_r[j][ENTRY_W-1-:ROW_AW];
        wr_bit_r[j] <= entry_r[j][BIT_AW-1:0];
      end
      wr_data_r <= lane_bit;
    end
  end

  assign o_wr_bit  = wr_bit_r;
  assign o_wr_data = wr_data_r;
  assign o_wr_row  = wr_row_r;

  // assertions
`ifndef SYNTHESIS
  if (!PARAMS_OK) begin : g_params
    $error("apz_encoder_coder: build parameters out of range");
  end

  cycle_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == CODER_RUN) |-> (cycle_r < CYCLE_W'(CYCLES)));

  phase_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_r < 2'(PHASES));

  phase_fixed_at_half_rate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == CODER_RUN && i_frame_rate == RATE_1_2) |-> (phase_r == 2'd0));

  entries_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (entry_r[0] < ENTRY_W'(ENTRIES)) && (entry_r[1] < ENTRY_W'(ENTRIES)) &&
    (entry_r[2] < ENTRY_W'(ENTRIES)) && (entry_r[3] < ENTRY_W'(ENTRIES)));

  writes_own_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) go |-> i_wr_free);

  frame_held_while_coding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r != CODER_IDLE) |-> i_frame_valid);

  rate_stable_while_coding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == CODER_RUN) && $past(
      state_r == CODER_RUN
  ) |-> $stable(
      i_frame_rate
  ));
`endif

endmodule
