// every user takes only part of the register map, so unused constants are expected here
/* verilator lint_off UNUSEDPARAM */
package apz_regs_pkg;

  import apz_pkg::*;

  localparam int unsigned APB_AW = 12;
  localparam int unsigned APB_DW = 32;
  localparam int unsigned RING_IDX_W = 16;
  localparam int unsigned RING_AW = 40;
  localparam int unsigned JOB_COUNT_W = 32;

  localparam logic [31:0] ID_VALUE = 32'h4150_5A01;

  // register offsets
  localparam logic [APB_AW-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_AW-1:0] ADDR_PARAMS = 12'h004;
  localparam logic [APB_AW-1:0] ADDR_CTRL = 12'h008;
  localparam logic [APB_AW-1:0] ADDR_STATUS = 12'h00C;
  localparam logic [APB_AW-1:0] ADDR_IRQ_STATUS = 12'h010;
  localparam logic [APB_AW-1:0] ADDR_IRQ_ENABLE = 12'h014;
  localparam logic [APB_AW-1:0] ADDR_JOB_CFG = 12'h020;
  localparam logic [APB_AW-1:0] ADDR_JOB_LLR = 12'h024;
  localparam logic [APB_AW-1:0] ADDR_JOB_COUNT = 12'h028;
  localparam logic [APB_AW-1:0] ADDR_JOB_CMD = 12'h02C;
  localparam logic [APB_AW-1:0] ADDR_JOB_STATUS = 12'h030;
  localparam logic [APB_AW-1:0] ADDR_JOB_ACCEPTED = 12'h034;
  localparam logic [APB_AW-1:0] ADDR_NEXT_SEQ = 12'h038;
  localparam logic [APB_AW-1:0] ADDR_OLDEST_SEQ = 12'h03C;
  localparam logic [APB_AW-1:0] ADDR_SYNC_CFG = 12'h040;
  localparam logic [APB_AW-1:0] ADDR_WDOG_CYCLES = 12'h044;
  localparam logic [APB_AW-1:0] ADDR_BRESP_TIMEOUT = 12'h048;
  localparam logic [APB_AW-1:0] ADDR_INJ_CMD = 12'h04C;
  localparam logic [APB_AW-1:0] ADDR_RING_BASE_LO = 12'h050;
  localparam logic [APB_AW-1:0] ADDR_RING_BASE_HI = 12'h054;
  localparam logic [APB_AW-1:0] ADDR_RING_ENTRIES = 12'h058;
  localparam logic [APB_AW-1:0] ADDR_RING_RD_IDX = 12'h05C;
  localparam logic [APB_AW-1:0] ADDR_RING_WR_IDX = 12'h060;
  localparam logic [APB_AW-1:0] ADDR_SYNC_ACQ = 12'h064;
  localparam logic [APB_AW-1:0] ADDR_SYNC_LOCK = 12'h068;
  localparam logic [APB_AW-1:0] ADDR_ENC_CTRL = 12'h070;
  localparam logic [APB_AW-1:0] ADDR_AP_CTRL = 12'h080;
  localparam logic [APB_AW-1:0] ADDR_AP_STATUS = 12'h084;
  localparam logic [APB_AW-1:0] ADDR_MARKER_BEAT = 12'h088;
  localparam logic [APB_AW-1:0] ADDR_AP_DELAY_BASE = 12'h090;
  localparam logic [APB_AW-1:0] ADDR_JOB_LLR_AP_BASE = 12'h0A0;
  localparam logic [APB_AW-1:0] ADDR_CNT_BASE = 12'h100;
  localparam logic [APB_AW-1:0] ADDR_AP_ABSENT_CNT_BASE = 12'h150;
  localparam logic [APB_AW-1:0] ADDR_AP_LATE_CNT_BASE = 12'h160;

  // error counters, in address order from ADDR_CNT_BASE
  typedef enum logic [4:0] {
    CNT_DROP_CW       = 5'd0,
    CNT_DROP_BEAT     = 5'd1,
    CNT_LOCK          = 5'd2,
    CNT_LOCK_LOSS     = 5'd3,
    CNT_CH_SEC        = 5'd4,
    CNT_CH_DED        = 5'd5,
    CNT_EXT_SEC       = 5'd6,
    CNT_EXT_DED       = 5'd7,
    CNT_OVF_CW        = 5'd8,
    CNT_GOOD          = 5'd9,
    CNT_FAILED        = 5'd10,
    CNT_WDOG          = 5'd11,
    CNT_RECORDS       = 5'd12,
    CNT_ENC_FRAMES    = 5'd13,
    CNT_ENC_LEN_ERR   = 5'd14,
    CNT_AXI_ERR       = 5'd15,
    CNT_BRESP_TIMEOUT = 5'd16
  } counter_e;

  localparam int unsigned N_COUNTERS = 17;
  localparam int unsigned COUNTER_W = 32;

  // interrupt status bits
  typedef enum logic [3:0] {
    IRQ_RECORD      = 4'd0,
    IRQ_JOB_END     = 4'd1,
    IRQ_JOB_REJECT  = 4'd2,
    IRQ_LOCK        = 4'd3,
    IRQ_LOSS        = 4'd4,
    IRQ_DROP        = 4'd5,
    IRQ_ECC_SEC     = 4'd6,
    IRQ_ECC_DED     = 4'd7,
    IRQ_AXI_ERR     = 4'd8,
    IRQ_TIMEOUT     = 4'd9,
    IRQ_WDOG_STUCK  = 4'd10,
    IRQ_SOFT_DONE   = 4'd11,
    IRQ_ENC_LEN_ERR = 4'd12,
    IRQ_AP_ABSENT   = 4'd13
  } irq_e;

  localparam int unsigned N_IRQ = 14;

  // field positions
  localparam int unsigned CTRL_ENABLE_BIT = 0;
  localparam int unsigned CTRL_LOOPBACK_BIT = 1;
  localparam int unsigned CTRL_SOFT_RESET_BIT = 2;

  localparam int unsigned JOB_CMD_PUSH_BIT = 0;
  localparam int unsigned JOB_CMD_FLUSH_BIT = 1;
  localparam int unsigned JOB_CMD_ABORT_BIT = 2;
  localparam int unsigned JOB_CMD_ABORT_JOB_LSB = 8;

  localparam int unsigned INJ_CHSTORE_BIT = 0;
  localparam int unsigned INJ_EXTR_BIT = 1;
  localparam int unsigned INJ_DOUBLE_BIT = 4;

  localparam int unsigned RING_BASE_LSB = 11;

  localparam int unsigned ITER_LIMIT_MAX = 16;

  // reset values
  // thresholds listed from M = 128 down to M = 16
  localparam mode_thr_t ACQ_THR_RESET = {6'd11, 6'd12, 6'd14, 6'd16};
  localparam mode_thr_t LOCK_THR_RESET = {6'd8, 6'd9, 6'd10, 6'd13};
  localparam logic [LOSS_W-1:0] LOSS_COUNT_RESET = 4'd3;
  localparam logic [31:0] WDOG_CYCLES_RESET = 32'h0004_0000;
  localparam logic [31:0] BRESP_TIMEOUT_RESET = 32'h0010_0000;
  localparam logic [RING_IDX_W-1:0] RING_ENTRIES_RESET = 16'd16;
  localparam logic [ITER_W-1:0] ITER_LIMIT_RESET = 5'd8;
  localparam logic [SCALE_W-1:0] SCALE_RESET = 8'd16;
  localparam logic [ERASE_W-1:0] ERASE_RESET = 12'd40;
  localparam logic [COUNT_W-1:0] PULSE_RESET = 4'd1;
  localparam ap_mask_t AP_ENABLE_RESET = 4'b0001;

  // settings registers by field
  typedef struct packed {
    job_t        job;
    logic [10:0] rsvd_23_13;
    iter_t       iter_limit;
    logic [1:0]  rsvd_7_6;
    logic        early_stop;
    rate_e       rate;
    logic [1:0]  rsvd_3_2;
    mode_e       mode;
  } job_cfg_reg_t;

  typedef struct packed {
    logic [3:0] rsvd_31_28;
    erase_t     erase;
    logic [7:0] rsvd_15_8;
    scale_t     scale;
  } job_llr_reg_t;

  typedef struct packed {
    logic [14:0] rsvd_31_17;
    logic        valid;
    beat_num_t   beat;
  } marker_beat_reg_t;

  typedef struct packed {
    logic [11:0]       rsvd_31_20;
    logic [LOSS_W-1:0] loss_count;
    logic [15:0]       rsvd_15_0;
  } sync_cfg_reg_t;

  // SYNC_ACQ and SYNC_LOCK, one byte a ppm order from M = 16 in the low byte
  typedef struct packed {
    logic [1:0]              rsvd;
    logic [MARKER_SUM_W-1:0] thr;
  } sync_thr_byte_t;

  typedef sync_thr_byte_t [MODE_COUNT-1:0] sync_thr_reg_t;

  typedef struct packed {
    logic [15:0] rsvd_31_16;
    count_t      pulse;
    logic [2:0]  rsvd_11_9;
    rate_e       rate;
    logic [1:0]  rsvd_7_6;
    mode_e       mode;
    logic [2:0]  rsvd_3_1;
    logic        enable;
  } enc_ctrl_reg_t;

  // how the last job ended
  typedef enum logic [1:0] {
    END_COUNT = 2'd0,
    END_FLUSH = 2'd1,
    END_ABORT = 2'd2,
    END_SOFT  = 2'd3
  } job_end_e;

  // job as pushed by software, scale and erasure metric of every aperture
  typedef struct packed {
    job_t                        job;
    mode_e                       mode;
    rate_e                       rate;
    iter_t                       iter_limit;
    logic                        early_stop;
    scale_t [N_APERTURE_MAX-1:0] scale;
    erase_t [N_APERTURE_MAX-1:0] erase;
    logic [JOB_COUNT_W-1:0]      count;
  } job_cfg_t;

  // job manager status
  typedef struct packed {
    logic [1:0]             count;
    job_t                   head_job;
    logic [JOB_COUNT_W-1:0] accepted;
    job_t                   last_job;
    job_end_e               last_end;
    logic                   ended;
    seq_t                   next_seq;
    logic                   soft_busy;
  } job_status_t;

  // soft reset sequence
  typedef enum logic [2:0] {
    SOFT_IDLE  = 3'd0,
    SOFT_STOP  = 3'd1,
    SOFT_DRAIN = 3'd2,
    SOFT_HOLD  = 3'd3,
    SOFT_LOST  = 3'd4
  } soft_state_e;

endpackage
/* verilator lint_on UNUSEDPARAM */
