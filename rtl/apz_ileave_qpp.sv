module apz_ileave_qpp
  import apz_pkg::*;
(
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_valid,
    input  rate_e                                    i_rate,
    input  step_t                                    i_step,
    output logic  [N_OUTER-1:0][1:0][BANK_IDX_W-1:0] o_bank,
    output logic  [N_OUTER-1:0][1:0][   BANK_AW-1:0] o_addr,
    output logic  [N_OUTER-1:0][1:0]                 o_use
);

  // three generators per engine: rate 1/2 uses x = 2t and 2t + 1, rate 2/3 uses x = 3q,
  // 3q + 1 and 3q + 2 for the step pair q
  localparam int unsigned N_GEN = 3;
  localparam int unsigned L12 = (T_RATE12 + N_OUTER - 1) / N_OUTER;
  localparam int unsigned L23 = (T_RATE23 + N_OUTER - 1) / N_OUTER;
  localparam int unsigned LAST12 = T_RATE12 - (N_OUTER - 1) * L12;
  localparam int unsigned LAST23 = T_RATE23 - (N_OUTER - 1) * L23;

  function automatic int unsigned qpp(input int unsigned x);
    int unsigned xm;
    xm = x % N_CODED;
    return (QPP_F1 * xm + QPP_F2 * ((xm * xm) % N_CODED)) % N_CODED;
  endfunction

  // pi(x + k) - pi(x), mod the codeword length
  function automatic int unsigned qpp_delta(input int unsigned x, input int unsigned k);
    return (qpp(x + k) + N_CODED - qpp(x)) % N_CODED;
  endfunction

  function automatic ilv_mixed_t to_mixed(input int unsigned v);
    ilv_mixed_t r;
    r.hi = BANK_AW'(v / N_BANK);
    r.lo = BANK_IDX_W'(v % N_BANK);
    return r;
  endfunction

  // sum mod the codeword length, kept as bank address and bank
  function automatic ilv_mixed_t mixed_add(input ilv_mixed_t a, input ilv_mixed_t b);
    logic       [BANK_IDX_W:0] lo_sum;
    logic       [   BANK_AW:0] hi_sum;
    logic                      carry;
    ilv_mixed_t                r;
    lo_sum = {1'b0, a.lo} + {1'b0, b.lo};
    carry  = lo_sum >= (BANK_IDX_W + 1)'(N_BANK);
    if (carry) lo_sum = lo_sum - (BANK_IDX_W + 1)'(N_BANK);
    hi_sum = {1'b0, a.hi} + {1'b0, b.hi} + {{BANK_AW{1'b0}}, carry};
    if (hi_sum >= (BANK_AW + 1)'(BANK_DEPTH)) hi_sum = hi_sum - (BANK_AW + 1)'(BANK_DEPTH);
    r.hi = hi_sum[BANK_AW-1:0];
    r.lo = lo_sum[BANK_IDX_W-1:0];
    return r;
  endfunction

  // first coded bit of a generator at step 0 of an engine
  function automatic int unsigned start_x(input bit rate23, input int unsigned e,
                                          input int unsigned g);
    if (rate23) return 3 * (L23 * e / 2) + g;
    return 2 * L12 * e + ((g == 1) ? 1 : 0);
  endfunction

  localparam ilv_mixed_t STEP12 = to_mixed(1680);
  localparam ilv_mixed_t STEP23 = to_mixed(3780);

  logic first;
  logic odd_step;
  logic rate23;

  assign first    = (i_step == '0);
  assign odd_step = i_step[0];
  assign rate23   = (i_rate == RATE_2_3);

  for (genvar e = 0; e < N_OUTER; e++) begin : g_engine
    localparam int unsigned STEPS12 = (e == N_OUTER - 1) ? LAST12 : L12;
    localparam int unsigned STEPS23 = (e == N_OUTER - 1) ? LAST23 : L23;

    ilv_mixed_t [N_GEN-1:0] pi_r;
    ilv_mixed_t [N_GEN-1:0] delta_r;
    ilv_mixed_t [N_GEN-1:0] pi_cur;
    ilv_mixed_t [N_GEN-1:0] delta_cur;
    logic       [N_GEN-1:0] advance;
    logic                   in_range;

    for (genvar g = 0; g < N_GEN; g++) begin : g_gen
      localparam ilv_mixed_t PI12 = to_mixed(qpp(start_x(1'b0, e, g)));
      localparam ilv_mixed_t PI23 = to_mixed(qpp(start_x(1'b1, e, g)));
      localparam ilv_mixed_t DELTA12 = to_mixed(qpp_delta(start_x(1'b0, e, g), 2));
      localparam ilv_mixed_t DELTA23 = to_mixed(qpp_delta(start_x(1'b1, e, g), 3));

      // the first step of a pass restarts from the engine's constants
      always_comb begin
        if (first) begin
          pi_cur[g]    = rate23 ? PI23 : PI12;
          delta_cur[g] = rate23 ? DELTA23 : DELTA12;
        end else begin
          pi_cur[g]    = pi_r[g];
          delta_cur[g] = delta_r[g];
        end
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          pi_r[g]    <= '0;
          delta_r[g] <= '0;
        end else if (i_valid) begin
          if (advance[g]) begin
            pi_r[g]    <= mixed_add(pi_cur[g], delta_cur[g]);
            delta_r[g] <= mixed_add(delta_cur[g], rate23 ? STEP23 : STEP12);
          end else begin
            pi_r[g]    <= pi_cur[g];
            delta_r[g] <= delta_cur[g];
          end
        end
      end
    end

    // step pairs advance c0 and the even c1 after the even step, the odd c1 after the odd one
    always_comb begin
      if (rate23) advance = odd_step ? 3'b100 : 3'b011;
      else advance = 3'b011;
    end

    assign in_range = rate23 ? (i_step < step_t'(STEPS23)) : (i_step < step_t'(STEPS12));

    assign o_bank[e][0] = pi_cur[0].lo;
    assign o_addr[e][0] = pi_cur[0].hi;
    assign o_bank[e][1] = (rate23 && odd_step) ? pi_cur[2].lo : pi_cur[1].lo;
    assign o_addr[e][1] = (rate23 && odd_step) ? pi_cur[2].hi : pi_cur[1].hi;
    assign o_use[e][0] = in_range && !(rate23 && odd_step);
    assign o_use[e][1] = in_range;
  end

  // lockstep step sequence
`ifndef SYNTHESIS
  step_t last_step_r;
  logic  seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r      <= 1'b0;
      last_step_r <= '0;
    end else if (i_valid) begin
      seen_r      <= 1'b1;
      last_step_r <= i_step;
    end
  end

  a_step_sequence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && seen_r && (i_step != '0) |-> i_step == last_step_r + 1'b1)
  else $error("apz_ileave_qpp: outer step %0d does not follow %0d", i_step, last_step_r);

  a_first_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !seen_r |-> i_step == '0)
  else $error("apz_ileave_qpp: first outer step is %0d", i_step);

  a_step_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> i_step < step_t'((i_rate == RATE_2_3) ? L23 : L12))
  else $error("apz_ileave_qpp: outer step %0d past the segment", i_step);
`endif

  if (!PARAMS_OK) begin : g_params
    $error("apz_ileave_qpp: illegal build parameters");
  end

endmodule
