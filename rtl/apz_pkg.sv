`ifndef APZ_NZ_MAX
`define APZ_NZ_MAX 4
`endif
`ifndef APZ_LLR_W
`define APZ_LLR_W 7
`endif
`ifndef APZ_SM_W
`define APZ_SM_W 8
`endif
`ifndef APZ_N_OUTER
`define APZ_N_OUTER 8
`endif
`ifndef APZ_WIN_LEN
`define APZ_WIN_LEN 32
`endif

package apz_pkg;

  // every unit uses only part of the shared constants
  /* verilator lint_off UNUSEDPARAM */

  // build parameters
  localparam int unsigned NZ_MAX = `APZ_NZ_MAX;
  localparam int unsigned LLR_W = `APZ_LLR_W;
  localparam int unsigned SM_W = `APZ_SM_W;
  localparam int unsigned N_OUTER = `APZ_N_OUTER;
  localparam int unsigned WIN_LEN = `APZ_WIN_LEN;

  localparam bit PARAMS_OK = (NZ_MAX >= 2) && (NZ_MAX <= 8) && (LLR_W >= 5) && (LLR_W <= 8) &&
      (SM_W >= 5) && (SM_W <= 10) && ((N_OUTER == 4) || (N_OUTER == 8) || (N_OUTER == 16)) &&
      (WIN_LEN == 32);

  // code geometry
  localparam int unsigned N_CODED = 15120;
  localparam int unsigned T_RATE12 = 7560;
  localparam int unsigned T_RATE23 = 10080;
  localparam int unsigned DATA_BYTES_RATE12 = 940;
  localparam int unsigned DATA_BYTES_RATE23 = 1255;
  localparam int unsigned FILL_BITS = 6;
  localparam int unsigned CRC_BITS = 32;
  localparam int unsigned TAIL_BITS = 2;
  localparam int unsigned QPP_F1 = 11;
  localparam int unsigned QPP_F2 = 210;
  localparam logic [31:0] CRC_POLY = 32'h04C1_1DB7;
  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;

  // slot stream
  localparam int unsigned LANES = 16;
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned BEAT_W = LANES * COUNT_W;
  localparam int unsigned SLOT_W = 7;
  localparam int unsigned MARKER_SYMS = 32;
  localparam int unsigned MARKER_SUM_W = 6;
  localparam int unsigned LOSS_W = 4;
  localparam int unsigned BEAT_IDX_W = SLOT_W - $clog2(LANES);

  // aperture inputs and the combiner
  localparam int unsigned N_APERTURE_MAX = 4;
  localparam int unsigned AP_TUSER_W = 32;
  localparam int unsigned BEAT_NUM_W = 16;
  localparam int unsigned AP_DELAY_W = 9;
  localparam int unsigned AP_SKEW_BEATS = 64;
  localparam int unsigned AP_FORCE_BEATS = 32;
  localparam int unsigned AP_ABSENT_RUN = 32;
  localparam int unsigned COMBINE_LAT = 4;

  // indices
  localparam int unsigned POS_W = 14;
  localparam int unsigned SYM_IDX_W = 12;
  localparam int unsigned STEP_W = 14;
  localparam int unsigned ROW_W = 10;
  localparam int unsigned ROWS = 945;
  localparam int unsigned ROW_SYMS = 4;
  localparam int unsigned MAX_SEGS = 4;
  localparam int unsigned IL_LANES = 16;

  // job and codeword fields
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned JOB_W = 8;
  localparam int unsigned ITER_W = 5;
  localparam int unsigned SCALE_W = 8;
  localparam int unsigned ERASE_W = 12;
  localparam int unsigned OVF_CNT_W = 12;
  localparam int unsigned CH_W = 12;

  // buffers
  localparam int unsigned N_CHBUF = 3;
  // codewords waiting in the channel store, so that one ended by a loss of sync, which holds no
  // buffer, waits beside a codeword in every buffer
  localparam int unsigned N_CHREC = N_CHBUF + 1;
  // records of discarded codewords whose event has not passed the compressor
  localparam int unsigned N_CHDISCARD = 3;
  localparam int unsigned N_SLOT = 2;
  localparam int unsigned N_DECBUF = 3;
  localparam int unsigned DEC_WORDS = 79;
  localparam int unsigned DEC_WORD_W = 128;
  localparam int unsigned DEC_ADDR_W = 7;

  // read latencies of the shared memory ports, request to data
  localparam int unsigned CHS_RD_LAT = 3;
  localparam int unsigned ILV_RD_LAT = 3;
  localparam int unsigned DEC_RD_LAT = 2;

  // extrinsic memory banks
  localparam int unsigned N_BANK = (N_OUTER == 16) ? 48 : 16;
  localparam int unsigned BANK_DEPTH = N_CODED / N_BANK;
  localparam int unsigned BANK_AW = $clog2(BANK_DEPTH);
  localparam int unsigned BANK_IDX_W = $clog2(N_BANK);

  // output dma bursts, status records and response deadlines
  localparam int unsigned DMA_BEAT_BYTES = DEC_WORD_W / 8;
  localparam int unsigned DMA_LEN_W = 4;
  localparam int unsigned DMA_STATUS_BEATS = 2;
  localparam int unsigned DMA_STATUS_IDX_W = (DMA_STATUS_BEATS > 1) ? $clog2(DMA_STATUS_BEATS) : 1;
  localparam int unsigned DMA_TIME_W = 33;

  // encoder code-bit buffer: banks of rows of bits
  localparam int unsigned ENC_BANKS = 4;
  localparam int unsigned ENC_ROW_AW = 6;
  localparam int unsigned ENC_BIT_AW = 6;

  // metric ranges
  localparam int signed LLR_MAX = (1 <<< (LLR_W - 1)) - 1;
  localparam int signed SM_MAX = (1 <<< (SM_W - 1)) - 1;

  function automatic int unsigned secded_check_w(int unsigned data_w);
    int unsigned r;
    r = 1;
    while ((1 << r) < data_w + r + 1) r++;
    return r + 1;
  endfunction

  typedef enum logic [1:0] {
    MODE_M16  = 2'd0,
    MODE_M32  = 2'd1,
    MODE_M64  = 2'd2,
    MODE_M128 = 2'd3
  } mode_e;

  typedef enum logic {
    RATE_1_2 = 1'b0,
    RATE_2_3 = 1'b1
  } rate_e;

  typedef enum logic [1:0] {
    SYNC_SEARCH   = 2'd0,
    SYNC_VERIFY   = 2'd1,
    SYNC_LOCK     = 2'd2,
    SYNC_FLYWHEEL = 2'd3
  } sync_state_e;

  // every value of the mode type, for tables indexed by mode
  localparam int unsigned MODE_COUNT = 2 ** $bits(mode_e);

  // marker thresholds by mode
  typedef logic [MODE_COUNT-1:0][MARKER_SUM_W-1:0] mode_thr_t;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic signed [LLR_W-1:0] llr_t;
  typedef logic signed [SM_W-1:0] sm_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [JOB_W-1:0] job_t;
  typedef logic [ITER_W-1:0] iter_t;
  typedef logic [SCALE_W-1:0] scale_t;
  typedef logic [ERASE_W-1:0] erase_t;
  typedef logic [AP_DELAY_W-1:0] ap_delay_t;
  typedef logic [N_APERTURE_MAX-1:0] ap_mask_t;
  typedef logic [BEAT_NUM_W-1:0] beat_num_t;
  typedef logic [CH_W-1:0] pair_metric_t;
  typedef logic [POS_W-1:0] pos_t;
  typedef logic [SYM_IDX_W-1:0] sym_idx_t;
  typedef logic [STEP_W-1:0] step_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [1:0] chbuf_t;
  typedef logic [0:0] slot_id_t;
  typedef logic [1:0] decbuf_t;

  typedef struct packed {
    slot_t slot;
    pair_metric_t metric;
  } pair_t;

  typedef struct packed {
    logic  valid;
    slot_t first;
    slot_t last;
  } span_t;

  // one compressed PPM symbol
  typedef struct packed {
    pair_t [NZ_MAX-1:0]         pairs;
    span_t [N_APERTURE_MAX-1:0] spans;
    logic                       overflow;
  } sym_t;

  localparam int unsigned SYM_W = $bits(sym_t);
  localparam int unsigned SYM_ECC_W = secded_check_w(SYM_W);
  localparam int unsigned LLR_ECC_W = secded_check_w(LLR_W);

  // per-codeword descriptor
  typedef struct packed {
    seq_t seq;
    job_t job;
    mode_e mode;
    rate_e rate;
    iter_t iter_limit;
    logic early_stop;
    scale_t [N_APERTURE_MAX-1:0] scale;
    erase_t [N_APERTURE_MAX-1:0] erase;
    ap_mask_t absent;
  } desc_t;

  // codeword outcome
  typedef struct packed {
    desc_t                desc;
    logic [ITER_W-1:0]    iters;
    logic                 crc_ok;
    logic                 good;
    logic [OVF_CNT_W-1:0] ovf_count;
    logic                 ecc_sec;
    logic                 ecc_ded;
    logic                 watchdog;
    logic                 aborted;
    logic                 sync_lost;
    logic                 has_data;
    decbuf_t              decbuf;
  } cw_result_t;

  // maxstar correction, entries for d = 0 .. 20
  function automatic logic [2:0] maxstar_lut(input int unsigned d);
    logic [2:0] table_val;
    case (d)
      0: table_val = 3'd6;
      1, 2: table_val = 3'd5;
      3, 4: table_val = 3'd4;
      5, 6, 7, 8: table_val = 3'd3;
      9, 10, 11, 12: table_val = 3'd2;
      13, 14, 15, 16, 17, 18, 19, 20: table_val = 3'd1;
      default: table_val = 3'd0;
    endcase
    return table_val;
  endfunction

  function automatic int unsigned mode_bits(input mode_e mode);
    return 4 + int'(mode);
  endfunction

  function automatic int unsigned mode_symbols(input mode_e mode);
    case (mode)
      MODE_M16: return 3780;
      MODE_M32: return 3024;
      MODE_M64: return 2520;
      default:  return 2160;
    endcase
  endfunction

  function automatic int unsigned mode_segments(input mode_e mode);
    case (mode)
      MODE_M16: return 4;
      MODE_M32: return 2;
      default:  return 1;
    endcase
  endfunction

  // extrinsic lane map: lane n carries bit lane_offset of the symbol of segment lane_seg, and
  // with one segment every lane counts in segment 0, the unused ones included
  function automatic logic lane_used(input mode_e mode, input int unsigned lane);
    return lane < mode_segments(mode) * mode_bits(mode);
  endfunction

  function automatic int unsigned lane_seg(input mode_e mode, input int unsigned lane);
    return (mode_segments(mode) > 1) ? lane / mode_bits(mode) : 0;
  endfunction

  function automatic int unsigned lane_offset(input mode_e mode, input int unsigned lane);
    return lane - lane_seg(mode, lane) * mode_bits(mode);
  endfunction

  function automatic int unsigned mode_beats_per_symbol(input mode_e mode);
    return 1 << int'(mode);
  endfunction

  function automatic int unsigned mode_frame_beats(input mode_e mode);
    case (mode)
      MODE_M16: return 3812;
      MODE_M32: return 6112;
      MODE_M64: return 10208;
      default:  return 17536;
    endcase
  endfunction

  function automatic int unsigned rate_data_bytes(input rate_e rate);
    return (rate == RATE_2_3) ? DATA_BYTES_RATE23 : DATA_BYTES_RATE12;
  endfunction

  // marker pulse slots, p_0 in the lowest field
  localparam logic [31:0][6:0] MARKER_M16 = {
    7'd7,
    7'd9,
    7'd10,
    7'd9,
    7'd6,
    7'd12,
    7'd4,
    7'd12,
    7'd14,
    7'd13,
    7'd1,
    7'd2,
    7'd5,
    7'd10,
    7'd15,
    7'd8,
    7'd1,
    7'd11,
    7'd2,
    7'd4,
    7'd8,
    7'd12,
    7'd0,
    7'd14,
    7'd3,
    7'd2,
    7'd0,
    7'd5,
    7'd15,
    7'd0,
    7'd8,
    7'd9
  };
  localparam logic [31:0][6:0] MARKER_M32 = {
    7'd8,
    7'd25,
    7'd16,
    7'd7,
    7'd23,
    7'd15,
    7'd29,
    7'd18,
    7'd26,
    7'd20,
    7'd17,
    7'd9,
    7'd12,
    7'd15,
    7'd7,
    7'd4,
    7'd5,
    7'd29,
    7'd3,
    7'd3,
    7'd11,
    7'd1,
    7'd1,
    7'd25,
    7'd0,
    7'd31,
    7'd8,
    7'd0,
    7'd21,
    7'd7,
    7'd0,
    7'd19
  };
  localparam logic [31:0][6:0] MARKER_M64 = {
    7'd42,
    7'd56,
    7'd51,
    7'd60,
    7'd10,
    7'd34,
    7'd50,
    7'd48,
    7'd51,
    7'd61,
    7'd53,
    7'd37,
    7'd26,
    7'd26,
    7'd12,
    7'd49,
    7'd30,
    7'd7,
    7'd18,
    7'd41,
    7'd15,
    7'd6,
    7'd43,
    7'd16,
    7'd8,
    7'd3,
    7'd62,
    7'd8,
    7'd16,
    7'd61,
    7'd0,
    7'd38
  };
  localparam logic [31:0][6:0] MARKER_M128 = {
    7'd2,
    7'd52,
    7'd124,
    7'd39,
    7'd40,
    7'd69,
    7'd79,
    7'd121,
    7'd10,
    7'd81,
    7'd12,
    7'd30,
    7'd119,
    7'd107,
    7'd37,
    7'd77,
    7'd70,
    7'd9,
    7'd123,
    7'd14,
    7'd82,
    7'd116,
    7'd99,
    7'd88,
    7'd66,
    7'd16,
    7'd3,
    7'd31,
    7'd2,
    7'd106,
    7'd3,
    7'd76
  };

  function automatic logic [6:0] marker_slot(input mode_e mode, input int unsigned j);
    case (mode)
      MODE_M16: return MARKER_M16[j];
      MODE_M32: return MARKER_M32[j];
      MODE_M64: return MARKER_M64[j];
      default:  return MARKER_M128[j];
    endcase
  endfunction

  /* verilator lint_on UNUSEDPARAM */

  // channel store buffers
  typedef enum logic [1:0] {
    BUF_FREE  = 2'd0,
    BUF_FILL  = 2'd1,
    BUF_HELD  = 2'd2,
    BUF_BOUND = 2'd3
  } buf_state_e;

  // dma states, record flags and queue entries
  typedef enum logic [2:0] {
    DMA_IDLE        = 3'd0,
    DMA_SPACE       = 3'd1,
    DMA_DATA        = 3'd2,
    DMA_DATA_RESP   = 3'd3,
    DMA_STATUS      = 3'd4,
    DMA_STATUS_RESP = 3'd5
  } dma_state_e;

  typedef struct packed {
    logic [21:0] reserved;
    logic        has_data;
    logic        lost_reset;
    logic        sync_lost;
    logic        aborted;
    logic        watchdog;
    logic        ecc_ded;
    logic        ecc_sec;
    logic        overflow;
    logic        crc_ok;
    logic        good;
  } rec_flags_t;

  typedef struct packed {
    logic [DMA_LEN_W-1:0]      len;
    logic                      status;
    decbuf_t                   buffer;
    logic [DEC_ADDR_W-1:0]     word;
    logic [DMA_BEAT_BYTES-1:0] last_strb;
  } dma_fetch_t;

  typedef struct packed {
    logic                        valid;
    logic                        status;
    logic [DMA_STATUS_IDX_W-1:0] status_idx;
    logic [DMA_BEAT_BYTES-1:0]   strb;
  } dma_tag_t;

  typedef struct packed {
    logic                  checked;
    logic [DMA_TIME_W-1:0] cycle;
  } dma_deadline_t;

  // interleaver position as bank address and bank
  typedef struct packed {
    logic [BANK_AW-1:0]    hi;
    logic [BANK_IDX_W-1:0] lo;
  } ilv_mixed_t;

  // encoder states and beat bundle
  typedef enum logic [1:0] {
    CODER_IDLE = 2'd0,
    CODER_RUN  = 2'd1,
    CODER_END  = 2'd2
  } coder_state_e;

  typedef enum logic [2:0] {
    INPUT_IDLE    = 3'd0,
    INPUT_DATA    = 3'd1,
    INPUT_FILL    = 3'd2,
    INPUT_TRAILER = 3'd3,
    INPUT_END     = 3'd4
  } input_state_e;

  typedef enum logic [1:0] {
    SEQ_IDLE   = 2'd0,
    SEQ_MARKER = 2'd1,
    SEQ_DATA   = 2'd2
  } mapper_seq_e;

  typedef struct packed {
    logic [BEAT_W-1:0] data;
    logic              last;
    logic              len_err;
  } mapper_beat_t;

  // decision buffer chunks
  typedef struct packed {
    logic [WIN_LEN-1:0] data;
    step_t              start;
    logic               first;
    logic               last;
    rate_e              rate;
    decbuf_t            buf_id;
  } chunk_entry_t;

  // iteration controller contexts
  typedef enum logic [2:0] {
    CTX_WAIT_INNER = 3'd0,
    CTX_INNER      = 3'd1,
    CTX_WAIT_OUTER = 3'd2,
    CTX_OUTER      = 3'd3,
    CTX_CHECK      = 3'd4,
    CTX_DONE       = 3'd5
  } ctx_state_e;

  typedef struct packed {
    ctx_state_e           state;
    desc_t                desc;
    chbuf_t               chbuf;
    slot_id_t             slot;
    decbuf_t              dec;
    logic                 bound;
    logic [OVF_CNT_W-1:0] ovf;
    logic                 sync_lost;
    iter_t                iters;
    logic                 crc_ok;
    logic                 sec;
    logic                 ded;
    logic                 wdog;
    logic                 aborted;
    logic                 stop;
    logic                 has_data;
    logic                 rel_pend;
  } ctx_t;

endpackage
