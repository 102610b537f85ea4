module apz_outer_acs
  import apz_pkg::*;
  import apz_outer_pkg::*;
#(
    parameter bit FORWARD = 1'b1
) (
    input  metric_t i_metric,
    input  branch_t i_branch,
    output metric_t o_metric
);

  // each new state n takes maxstar(x_n, y_n) with x_n = d(p_n) + gx_n and
  // y_n = d(q_n) + gy_n, picked from the four candidates x|y_n - x|y_0, whose
  // branch parts are formed ahead of the loop, and the two corrections are
  // added after the pick

  function automatic acs_kind_e kind_of(input int n);
    case (n)
      0: return KIND_ZERO;
      1: return FORWARD ? KIND_DIFF : KIND_SUM;
      2: return FORWARD ? KIND_SUM : KIND_DIFF;
      default: return KIND_DIFF_NEG;
    endcase
  endfunction

  function automatic int p_state(input int n);
    if (FORWARD) return (n % 2 == 0) ? 0 : 2;
    return (n < 2) ? 0 : 1;
  endfunction

  function automatic int q_state(input int n);
    if (FORWARD) return (n % 2 == 0) ? 1 : 3;
    return (n < 2) ? 2 : 3;
  endfunction

  // correction of a signed difference, folded so that no negation is needed
  function automatic logic [2:0] correction(input acs_t value);
    acs_t folded;
    folded = value ^ {ACS_W{value[ACS_W-1]}};
    if (value[ACS_W-1]) return (folded >= acs_t'(20)) ? 3'd0 : maxstar_lut(32'(folded) + 1);
    return (folded > acs_t'(20)) ? 3'd0 : maxstar_lut(32'(folded));
  endfunction

  function automatic sm_t saturate(input acs_t value);
    if (value > acs_t'(SAT)) return sm_t'(SAT);
    if (value < acs_t'(-SAT)) return sm_t'(-SAT);
    return sm_t'(value);
  endfunction

  br_t        compare_offset  [  4];
  br_t        candidate_offset[1:3] [2][2];
  acs_t       state_metric    [  4];
  acs_t       compare         [  4];
  logic       take_x          [  4];
  logic [2:0] lut             [  4];
  acs_t       candidate       [1:3] [2][2];
  acs_t       picked          [1:3];
  acs_t       difference      [1:3];

  // metrics of the previous step
  always_comb begin
    state_metric[0] = '0;
    for (int s = 1; s < 4; s++) state_metric[s] = acs_t'($signed(i_metric[s]));
  end

  // comparison offset gx_n - gy_n
  always_comb begin
    for (int n = 0; n < 4; n++) begin
      case (kind_of(
          n
      ))
        KIND_ZERO: compare_offset[n] = i_branch.sum_neg;
        KIND_SUM:  compare_offset[n] = i_branch.sum;
        KIND_DIFF: compare_offset[n] = i_branch.diff;
        default:   compare_offset[n] = i_branch.diff_neg;
      endcase
    end
  end

  // candidate offset (take_x ? gx_n : gy_n) - (take_x0 ? 0 : sum)
  always_comb begin
    for (int n = 1; n < 4; n++) begin
      case (kind_of(
          n
      ))
        KIND_SUM: begin
          candidate_offset[n][1][1] = i_branch.sum;
          candidate_offset[n][1][0] = '0;
          candidate_offset[n][0][1] = '0;
          candidate_offset[n][0][0] = i_branch.sum_neg;
        end
        KIND_DIFF: begin
          candidate_offset[n][1][1] = i_branch.prior1;
          candidate_offset[n][1][0] = i_branch.prior0_neg;
          candidate_offset[n][0][1] = i_branch.prior0;
          candidate_offset[n][0][0] = i_branch.prior1_neg;
        end
        default: begin
          candidate_offset[n][1][1] = i_branch.prior0;
          candidate_offset[n][1][0] = i_branch.prior1_neg;
          candidate_offset[n][0][1] = i_branch.prior1;
          candidate_offset[n][0][0] = i_branch.prior0_neg;
        end
      endcase
    end
  end

  // compare and correction
  always_comb begin
    for (int n = 0; n < 4; n++) begin
      compare[n] = state_metric[p_state(n)] - state_metric[q_state(n)] + acs_t'(compare_offset[n]);
      take_x[n] = ~compare[n][ACS_W-1];
      lut[n] = correction(compare[n]);
    end
  end

  // candidate differences
  always_comb begin
    for (int n = 1; n < 4; n++) begin
      for (int sx = 0; sx < 2; sx++) begin
        for (int s0 = 0; s0 < 2; s0++) begin
          candidate[n][sx][s0] = ((sx == 1) ? state_metric[p_state(n)] : state_metric[q_state(n)]) -
              ((s0 == 1) ? state_metric[p_state(0)] : state_metric[q_state(0)]) +
              acs_t'(candidate_offset[n][sx][s0]);
        end
      end
    end
  end

  // select, correct and saturate
  always_comb begin
    for (int n = 1; n < 4; n++) begin
      picked[n] = candidate[n][take_x[n]][take_x[0]];
      difference[n] = picked[n] + acs_t'({1'b0, lut[n]}) - acs_t'({1'b0, lut[0]});
    end
    o_metric[1] = saturate(difference[1]);
    o_metric[2] = saturate(difference[2]);
    o_metric[3] = saturate(difference[3]);
  end

`ifndef SYNTHESIS
  // the narrow adders never wrap
  always_comb begin
    for (int n = 0; n < 4; n++) begin
      assert (int'(compare[n]) == int'(state_metric[p_state(
          n
      )]) - int'(state_metric[q_state(
          n
      )]) + int'(compare_offset[n]))
      else $error("outer acs compare wrapped on state %0d", n);
    end
    for (int n = 1; n < 4; n++) begin
      assert (int'(difference[n]) == int'(candidate[n][take_x[n]][take_x[0]]) + int'(lut[n]) -
              int'(lut[0]))
      else $error("outer acs difference wrapped on state %0d", n);
    end
  end
`endif

endmodule
