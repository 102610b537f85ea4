package apz_outer_pkg;

  import apz_pkg::*;

  // segment geometry
  localparam int unsigned SEG_LEN_RATE12 = (T_RATE12 + N_OUTER - 1) / N_OUTER;
  localparam int unsigned SEG_LEN_RATE23 = (T_RATE23 + N_OUTER - 1) / N_OUTER;
  localparam int unsigned LAST_LEN_RATE12 = T_RATE12 - (N_OUTER - 1) * SEG_LEN_RATE12;
  localparam int unsigned LAST_LEN_RATE23 = T_RATE23 - (N_OUTER - 1) * SEG_LEN_RATE23;
  localparam int unsigned WINDOWS_RATE12 = (SEG_LEN_RATE12 + WIN_LEN - 1) / WIN_LEN;
  localparam int unsigned WINDOWS_RATE23 = (SEG_LEN_RATE23 + WIN_LEN - 1) / WIN_LEN;
  localparam int unsigned MAX_WINDOWS =
      (WINDOWS_RATE23 > WINDOWS_RATE12) ? WINDOWS_RATE23 : WINDOWS_RATE12;

  // the last engine must have as many windows as the others
  localparam bit GEOMETRY_OK =
      ((LAST_LEN_RATE12 + WIN_LEN - 1) / WIN_LEN == WINDOWS_RATE12) &&
      ((LAST_LEN_RATE23 + WIN_LEN - 1) / WIN_LEN == WINDOWS_RATE23) &&
      (SEG_LEN_RATE23 % 2 == 0);

  localparam int unsigned WIN_OFS_W = $clog2(WIN_LEN);
  localparam int unsigned WIN_IDX_W = $clog2(MAX_WINDOWS);
  localparam int unsigned WS_DEPTH = 2 * WIN_LEN;
  localparam int unsigned WS_AW = WIN_OFS_W + 1;
  localparam int unsigned BND_DEPTH = N_SLOT << WIN_IDX_W;
  localparam int unsigned BND_AW = WIN_IDX_W + 1;

  // arithmetic widths
  localparam int unsigned WIDE_IN = (SM_W > LLR_W) ? SM_W : LLR_W;
  localparam int unsigned BR_W = LLR_W + 2;
  localparam int unsigned ACS_W = WIDE_IN + 3;
  localparam int unsigned V_W = WIDE_IN + 3;
  localparam int unsigned APP_W = V_W + 2;

  localparam int signed SAT = SM_MAX;

  typedef logic signed [BR_W-1:0] br_t;
  typedef logic signed [ACS_W-1:0] acs_t;
  typedef logic signed [V_W-1:0] vm_t;
  typedef logic signed [APP_W-1:0] app_t;
  typedef logic [WIN_IDX_W-1:0] win_idx_t;
  typedef logic [WS_AW-1:0] ws_addr_t;
  typedef logic [BND_AW-1:0] bnd_addr_t;

  // state metrics as differences to state 0, index 1 to 3
  typedef sm_t [3:1] metric_t;

  localparam metric_t METRIC_KNOWN = {3{sm_t'(-SAT)}};
  localparam metric_t METRIC_UNKNOWN = '0;

  // branch terms of one step, formed ahead of the recursion
  typedef struct packed {
    br_t sum;
    br_t sum_neg;
    br_t prior0;
    br_t prior0_neg;
    br_t prior1;
    br_t prior1_neg;
    br_t diff;
    br_t diff_neg;
  } branch_t;

  function automatic branch_t branch_of(input llr_t prior0, input llr_t prior1);
    branch_t branch;
    branch.prior0 = br_t'(prior0);
    branch.prior1 = br_t'(prior1);
    branch.prior0_neg = -br_t'(prior0);
    branch.prior1_neg = -br_t'(prior1);
    branch.sum = br_t'(prior0) + br_t'(prior1);
    branch.sum_neg = -(br_t'(prior0) + br_t'(prior1));
    branch.diff = br_t'(prior1) - br_t'(prior0);
    branch.diff_neg = br_t'(prior0) - br_t'(prior1);
    return branch;
  endfunction

  // pass geometry by rate
  function automatic step_t seg_len(input rate_e rate);
    return (rate == RATE_2_3) ? step_t'(SEG_LEN_RATE23) : step_t'(SEG_LEN_RATE12);
  endfunction

  function automatic step_t last_len(input rate_e rate);
    return (rate == RATE_2_3) ? step_t'(LAST_LEN_RATE23) : step_t'(LAST_LEN_RATE12);
  endfunction

  function automatic win_idx_t last_window(input rate_e rate);
    return (rate == RATE_2_3) ? win_idx_t'(WINDOWS_RATE23 - 1) : win_idx_t'(WINDOWS_RATE12 - 1);
  endfunction

  // acs candidates and pass control
  typedef enum logic [1:0] {
    KIND_ZERO,
    KIND_SUM,
    KIND_DIFF,
    KIND_DIFF_NEG
  } acs_kind_e;

  typedef enum logic [1:0] {
    OUTER_IDLE,
    OUTER_RUN,
    OUTER_DRAIN
  } outer_state_e;

  typedef struct packed {
    logic     valid;
    logic     valid_last;
    logic     first;
    logic     first_last;
    logic     seg_end;
    logic     window_end;
    win_idx_t window;
    step_t    step;
  } beta_stage_t;

endpackage
