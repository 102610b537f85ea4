package apz_inner_pkg;

  import apz_pkg::*;

  // lane array
  localparam int unsigned SLOT_LANES = 64;
  localparam int unsigned GROUPS = 4;
  localparam int unsigned GROUP_LANES = 16;
  localparam int unsigned MAX_BITS = 7;

  // segment geometry
  localparam int unsigned LEN_M16 = 945;
  localparam int unsigned LEN_M32 = 1512;
  localparam int unsigned LEN_M64 = 2520;
  localparam int unsigned LEN_M128 = 2160;
  localparam int unsigned WIN_OFS_W = $clog2(WIN_LEN);
  localparam int unsigned WS_DEPTH = 2 * WIN_LEN;
  localparam int unsigned WS_AW = WIN_OFS_W + 1;
  localparam int unsigned WIN_IDX_W = 7;
  localparam int unsigned SEG_IDX_W = 12;

  // boundary windows per segment bank: 79 (M = 64), 48 (M = 32) and 30 (M = 16)
  localparam int unsigned WINDOWS_M16 = (LEN_M16 + WIN_LEN - 1) / WIN_LEN;
  localparam int unsigned WINDOWS_M32 = (LEN_M32 + WIN_LEN - 1) / WIN_LEN;
  localparam int unsigned WINDOWS_M64 = (LEN_M64 + WIN_LEN - 1) / WIN_LEN;
  localparam int unsigned WINDOWS_M128 = (LEN_M128 + WIN_LEN - 1) / WIN_LEN;

  // channel metric stages of the lane array: span compares, erasure sum, add and saturate, gamma
  localparam int unsigned LANE_LAT = 4;

  // erasure metric sums by the mask of spans that hold a slot
  localparam int unsigned SPAN_MASKS = 2 ** N_APERTURE_MAX;
  typedef pair_metric_t [SPAN_MASKS-1:0] erase_sums_t;

  // arithmetic widths
  localparam int unsigned PSUM_W = LLR_W + 3;
  localparam int unsigned TREE_W = CH_W + 3;
  localparam int unsigned DIFF_W = TREE_W + 1;
  localparam int unsigned ARG_W = SM_W + 2;
  localparam int unsigned SUM_W = SM_W + 3;
  localparam int unsigned APP_W = TREE_W + 2;

  // loop clamps, exact for every metric in -SM_MAX .. SM_MAX
  localparam int signed ARG_LIM = SM_MAX + 21;
  localparam int signed OFS_LIM = 3 * SM_MAX + 22;

  typedef logic signed [CH_W:0] ch_t;
  typedef logic signed [PSUM_W-1:0] psum_t;
  typedef logic signed [TREE_W-1:0] tree_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [ARG_W-1:0] arg_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [APP_W-1:0] app_t;
  typedef logic [WS_AW-1:0] ws_addr_t;
  typedef logic [WIN_IDX_W-1:0] win_idx_t;
  typedef logic [SEG_IDX_W-1:0] seg_idx_t;

  // one loop step: d' = sat(ofs + F(d + arg1) - F(d + arg0))
  typedef struct packed {
    sum_t ofs;
    arg_t arg1;
    arg_t arg0;
  } rec_par_t;

  // window store entry
  typedef struct packed {
    sym_t [MAX_SEGS-1:0]     sym;
    llr_t [IL_LANES-1:0]     prior;
    rec_par_t [MAX_SEGS-1:0] beta_par;
    sm_t [MAX_SEGS-1:0]      alpha;
  } ws_entry_t;

  localparam int unsigned WS_W = $bits(ws_entry_t);

  function automatic seg_idx_t seg_len(input mode_e mode);
    case (mode)
      MODE_M16: return seg_idx_t'(LEN_M16);
      MODE_M32: return seg_idx_t'(LEN_M32);
      MODE_M64: return seg_idx_t'(LEN_M64);
      default:  return seg_idx_t'(LEN_M128);
    endcase
  endfunction

  function automatic win_idx_t last_window(input mode_e mode);
    case (mode)
      MODE_M16: return win_idx_t'(WINDOWS_M16 - 1);
      MODE_M32: return win_idx_t'(WINDOWS_M32 - 1);
      MODE_M64: return win_idx_t'(WINDOWS_M64 - 1);
      default:  return win_idx_t'(WINDOWS_M128 - 1);
    endcase
  endfunction

  function automatic int unsigned bank_windows(input int unsigned seg);
    case (seg)
      0: return WINDOWS_M64;
      1: return WINDOWS_M32;
      default: return WINDOWS_M16;
    endcase
  endfunction

  // first symbol of a segment
  function automatic sym_idx_t seg_start(input mode_e mode, input int unsigned seg);
    case (mode)
      MODE_M16: return sym_idx_t'(seg * LEN_M16);
      MODE_M32: return sym_idx_t'(seg[0] * LEN_M32);
      default:  return '0;
    endcase
  endfunction

  function automatic logic seg_active(input mode_e mode, input int unsigned seg);
    return seg < mode_segments(mode);
  endfunction

  // tree nodes: super-gamma by [state][parity of the word bits below], extrinsic by
  // [word bit][bit value]
  typedef tree_t [1:0][1:0] sg_node_t;
  typedef tree_t [MAX_BITS-1:0][1:0] ext_bits_t;

  // pipeline stages of a lane group, the edge values and levels 1 to 3
  localparam int unsigned EXT_GROUP_LAT = 5;
  localparam int unsigned SG_GROUP_LAT = 3;

  // segment of a lane group
  function automatic int unsigned group_seg(input mode_e mode, input int unsigned group);
    case (mode)
      MODE_M16: return group;
      MODE_M32: return group >> 1;
      default:  return 0;
    endcase
  endfunction

  // input word of a lane, u_0 is the most significant bit
  function automatic logic [MAX_BITS-1:0] lane_word(input mode_e mode, input logic half,
                                                    input logic [5:0] lane);
    logic [MAX_BITS-1:0] word;
    word = {1'b0, lane};
    case (mode)
      MODE_M16: word = word & 7'h0f;
      MODE_M32: word = word & 7'h1f;
      MODE_M64: word = word & 7'h3f;
      default:  word = {half, word[5:0]};
    endcase
    return word;
  endfunction

  function automatic logic lane_parity(input mode_e mode, input logic half, input logic [5:0] lane);
    return ^lane_word(mode, half, lane);
  endfunction

  // slot of the edge from state 0, the edge from state 1 uses the odd neighbour
  function automatic slot_t lane_slot(input mode_e mode, input logic half, input logic [5:0] lane);
    logic        [MAX_BITS-1:0] word;
    logic        [MAX_BITS-1:0] acc;
    logic        [MAX_BITS-2:0] low;
    logic        [MAX_BITS-2:0] mask;
    logic        [MAX_BITS-2:0] index;
    logic                       bit_r;
    int unsigned                m;
    m = mode_bits(mode);
    word = lane_word(mode, half, lane);

    // accumulator, msb first
    acc = '0;
    bit_r = 1'b0;
    for (int i = MAX_BITS - 1; i >= 0; i--) begin
      if (i < int'(m)) begin
        bit_r  = bit_r ^ word[i];
        acc[i] = bit_r;
      end
    end

    // inverse anti-gray label
    mask  = ((MAX_BITS - 1)'(1) << (m - 1)) - (MAX_BITS - 1)'(1);
    low   = acc[m-1] ? (~acc[MAX_BITS-2:0] & mask) : acc[MAX_BITS-2:0];
    index = '0;
    bit_r = 1'b0;
    for (int i = MAX_BITS - 2; i >= 0; i--) begin
      if (i < int'(m) - 1) begin
        bit_r = bit_r ^ low[i];
        index[i] = bit_r;
      end
    end
    return slot_t'({index, acc[m-1]});
  endfunction

  // prior of word bit b of a segment (b = 0 is u_(m-1)), 0 past m
  function automatic llr_t seg_prior(input mode_e mode, input llr_t [IL_LANES-1:0] prior,
                                     input int unsigned seg, input int unsigned b);
    int unsigned m;
    m = mode_bits(mode);
    if (b >= m) return '0;
    return prior[seg*m+m-1-b];
  endfunction

  function automatic llr_t group_prior(input mode_e mode, input llr_t [IL_LANES-1:0] prior,
                                       input int unsigned group, input int unsigned b);
    return seg_prior(mode, prior, group_seg(mode, group), b);
  endfunction

  // input word bit of an extrinsic lane, kept in range on the unused lanes of one segment
  function automatic int unsigned lane_word_bit(input mode_e mode, input int unsigned lane);
    return mode_bits(mode) - 1 - lane_offset(mode, lane) % mode_bits(mode);
  endfunction

  // maxstar(0, x) for -20 <= x <= 20, indexed by the low six bits of x
  function automatic logic [4:0] near_f(input logic [5:0] x);
    int value;
    value = int'($signed(x));
    if (value < 0) return 5'(maxstar_lut(-value));
    return 5'(value + int'(maxstar_lut(value)));
  endfunction

  // F(x) = maxstar(0, x) on the loop's argument range
  function automatic sum_t loop_f(input arg_t x);
    if (x >= arg_t'(21)) return sum_t'(x);
    if (x <= -arg_t'(21)) return '0;
    return sum_t'(near_f(x[5:0]));
  endfunction

  function automatic pair_metric_t usat_ch(input logic [CH_W:0] x);
    return x[CH_W] ? '1 : x[CH_W-1:0];
  endfunction

  function automatic sm_t sat_sm(input sum_t x);
    if (x > sum_t'(SM_MAX)) return sm_t'(SM_MAX);
    if (x < -sum_t'(SM_MAX)) return sm_t'(-SM_MAX);
    return sm_t'(x);
  endfunction

  function automatic llr_t sat_llr(input app_t x);
    if (x > app_t'(LLR_MAX)) return llr_t'(LLR_MAX);
    if (x < -app_t'(LLR_MAX)) return llr_t'(-LLR_MAX);
    return llr_t'(x);
  endfunction

  // window store inputs
  typedef struct packed {
    sym_t [MAX_SEGS-1:0] sym;
    llr_t [IL_LANES-1:0] prior;
  } wstore_input_t;

  // pass control
  typedef enum logic [2:0] {
    INNER_IDLE  = 3'd0,
    INNER_INIT  = 3'd1,
    INNER_RUN   = 3'd2,
    INNER_DRAIN = 3'd3,
    INNER_DONE  = 3'd4
  } inner_state_e;

endpackage
