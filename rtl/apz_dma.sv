module apz_dma
  import apz_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dp_rst_n,

    // ring settings
    input  logic        i_cfg_enable,
    // the ring base is 2 KiB aligned, its low bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [39:0] i_cfg_ring_base,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [15:0] i_cfg_ring_entries,
    input  logic [15:0] i_cfg_ring_rd_idx,
    input  logic [31:0] i_cfg_bresp_timeout,
    output logic [15:0] o_ring_wr_idx,

    // completions and decision buffers
    input  logic                        i_cmp_valid,
    output logic                        o_cmp_ready,
    input  cw_result_t                  i_cmp,
    output logic                        o_dec_rd_valid,
    output decbuf_t                     o_dec_rd_buf,
    output logic       [DEC_ADDR_W-1:0] o_dec_rd_word,
    input  logic       [DEC_WORD_W-1:0] i_dec_rd_data,
    output logic                        o_dec_free_valid,
    output decbuf_t                     o_dec_free_buf,

    // soft reset handshake
    input  logic i_soft_req,
    output logic o_drained,
    input  logic i_lost_valid,
    input  seq_t i_lost_upto,
    output seq_t o_oldest_unreported,

    // axi4 write master
    output logic         o_m_awvalid,
    input  logic         i_m_awready,
    output logic [ 39:0] o_m_awaddr,
    output logic [  7:0] o_m_awlen,
    output logic [  2:0] o_m_awsize,
    output logic [  1:0] o_m_awburst,
    output logic [  3:0] o_m_awid,
    output logic [  3:0] o_m_awcache,
    output logic [  2:0] o_m_awprot,
    output logic         o_m_wvalid,
    input  logic         i_m_wready,
    output logic [127:0] o_m_wdata,
    output logic [ 15:0] o_m_wstrb,
    output logic         o_m_wlast,
    input  logic         i_m_bvalid,
    output logic         o_m_bready,
    input  logic [  1:0] i_m_bresp,
    input  logic [  3:0] i_m_bid,

    // status and interrupt events
    output logic o_busy,
    output logic o_halted,
    output logic o_ev_record,
    output logic o_ev_axi_err,
    output logic o_ev_timeout
);

  localparam int unsigned ENTRY_SHIFT = 11;
  localparam int unsigned IDX_W = 16;
  localparam int unsigned ADDR_W = 40;
  localparam int unsigned MAX_BURST = 16;
  localparam int unsigned BEATS_W = $clog2(DEC_WORDS + 1);
  localparam int unsigned FRAME_OFFSET = 0;
  localparam int unsigned STATUS_OFFSET = 'h7E0;
  localparam int unsigned OWED_W = 5;
  localparam int unsigned OWED_MAX = 8;
  localparam int unsigned W_AHEAD = 4;
  localparam logic [3:0] AXI_ID = 4'd0;
  localparam logic [3:0] AXI_CACHE = 4'b0011;
  localparam logic [2:0] AXI_PROT = 3'b000;

  logic dp_rst_n;
  assign dp_rst_n = i_rst_n && i_dp_rst_n;

  // status record, byte k of the record in bits 8k+7 .. 8k
  localparam int unsigned REC_SEQ = 0;
  localparam int unsigned REC_JOB = 16;
  localparam int unsigned REC_MODE = 24;
  localparam int unsigned REC_RATE = 28;
  localparam int unsigned REC_EARLY = 29;
  localparam int unsigned REC_ITERS = 32;
  localparam int unsigned REC_LIMIT = 40;
  localparam int unsigned REC_OVF = 48;
  localparam int unsigned REC_FLAGS = 64;
  localparam int unsigned REC_LENGTH = 96;
  localparam int unsigned REC_ERASE = 112;
  localparam int unsigned REC_SCALE = 128;
  localparam int unsigned REC_ABSENT = 136;
  localparam int unsigned REC_W = DMA_STATUS_BEATS * DEC_WORD_W;

  // the decision buffer number and the settings of apertures 1 to 3 are not part of the record
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [REC_W-1:0] status_image(input cw_result_t result);
    /* verilator lint_on UNUSEDSIGNAL */
    logic       [REC_W-1:0] image;
    rec_flags_t             flags;
    logic       [     15:0] length;
    flags = '{
        reserved: '0,
        has_data: result.has_data,
        lost_reset: 1'b0,
        sync_lost: result.sync_lost,
        aborted: result.aborted,
        watchdog: result.watchdog,
        ecc_ded: result.ecc_ded,
        ecc_sec: result.ecc_sec,
        overflow: (result.ovf_count != '0),
        crc_ok: result.crc_ok,
        good: result.good
    };
    length = '0;
    if (result.has_data) length = 16'(rate_data_bytes(result.desc.rate));
    image = '0;
    image[REC_SEQ+:SEQ_W] = result.desc.seq;
    image[REC_JOB+:JOB_W] = result.desc.job;
    image[REC_MODE+:2] = result.desc.mode;
    image[REC_RATE] = result.desc.rate;
    image[REC_EARLY] = result.desc.early_stop;
    image[REC_ITERS+:ITER_W] = result.iters;
    image[REC_LIMIT+:ITER_W] = result.desc.iter_limit;
    image[REC_OVF+:OVF_CNT_W] = result.ovf_count;
    image[REC_FLAGS+:32] = flags;
    image[REC_LENGTH+:16] = length;
    image[REC_ERASE+:ERASE_W] = result.desc.erase[0];
    image[REC_SCALE+:SCALE_W] = result.desc.scale[0];
    image[REC_ABSENT+:N_APERTURE_MAX] = result.desc.absent;
    return image;
  endfunction

  // a lost-to-reset record carries its number and the flag only
  function automatic logic [REC_W-1:0] lost_image(input seq_t seq);
    logic       [REC_W-1:0] image;
    rec_flags_t             flags;
    flags = '0;
    flags.lost_reset = 1'b1;
    image = '0;
    image[REC_SEQ+:SEQ_W] = seq;
    image[REC_FLAGS+:32] = flags;
    return image;
  endfunction

  // hard-domain bookkeeping
  logic       [           IDX_W-1:0]                 wr_idx_r;
  logic       [           IDX_W-1:0]                 wr_idx_next;
  seq_t                                              oldest_r;
  logic                                              lost_pend_r;
  logic                                              status_owed_r;
  logic                                              status_ok_r;
  logic                                              status_cut_r;
  logic                                              closing;
  logic                                              ev_record_r;
  logic                                              ev_axi_err_r;
  logic                                              commit;
  logic                                              lost_done;

  // datapath state
  dma_state_e                                        state_r;
  cw_result_t                                        cmp_r;
  logic                                              lost_r;
  logic                                              lost_have_r;
  seq_t                                              lost_upto_r;
  logic                                              halt_err_r;
  logic                                              free_valid_r;
  decbuf_t                                           free_buf_r;
  logic       [          ADDR_W-1:0]                 entry_addr_r;
  logic       [          ADDR_W-1:0]                 burst_addr_r;
  logic       [          ADDR_W-1:0]                 status_addr_r;
  logic       [         BEATS_W-1:0]                 beats_left_r;
  logic       [      DEC_ADDR_W-1:0]                 word_r;
  logic       [          OWED_W-1:0]                 pending_r;
  logic       [DMA_STATUS_BEATS-1:0][DEC_WORD_W-1:0] status_r;

  // write engine and response tracker
  logic                                              drain;
  logic                                              halted;
  logic                                              timed_out;
  logic       [          OWED_W-1:0]                 owed;
  logic                                              resp_valid;
  logic                                              resp_err;
  logic                                              resp_live;
  logic                                              resp_live_err;
  logic                                              w_cleared;
  logic                                              aw_done;
  logic                                              wlast_done;
  logic                                              cmd_valid;
  logic                                              cmd_ready;
  logic                                              cmd_done;
  logic       [          ADDR_W-1:0]                 cmd_addr;
  logic       [                 3:0]                 cmd_len;
  logic                                              cmd_status;
  logic       [      DEC_ADDR_W-1:0]                 cmd_word;
  logic       [  DMA_BEAT_BYTES-1:0]                 cmd_last_strb;

  assign halted = halt_err_r || timed_out;
  assign drain  = i_soft_req || halted;

  // ring space
  logic ring_space;

  assign wr_idx_next = (wr_idx_r + 1'b1 >= i_cfg_ring_entries) ? '0 : wr_idx_r + 1'b1;
  assign ring_space  = (wr_idx_next != i_cfg_ring_rd_idx);

  // frame geometry
  logic [       BEATS_W-1:0] frame_beats;
  logic [DMA_BEAT_BYTES-1:0] frame_last_strb;
  logic [       BEATS_W-1:0] burst_beats;
  logic                      burst_final;

  always_comb begin
    if (cmp_r.desc.rate == RATE_2_3) begin
      frame_beats = BEATS_W'((DATA_BYTES_RATE23 + DMA_BEAT_BYTES - 1) / DMA_BEAT_BYTES);
      frame_last_strb = DMA_BEAT_BYTES'((1 << (DATA_BYTES_RATE23 % DMA_BEAT_BYTES)) - 1);
    end else begin
      frame_beats = BEATS_W'((DATA_BYTES_RATE12 + DMA_BEAT_BYTES - 1) / DMA_BEAT_BYTES);
      frame_last_strb = DMA_BEAT_BYTES'((1 << (DATA_BYTES_RATE12 % DMA_BEAT_BYTES)) - 1);
    end
  end

  // 16-beat bursts, last one shorter
  assign burst_beats = (beats_left_r < BEATS_W'(MAX_BURST)) ? beats_left_r : BEATS_W'(MAX_BURST);
  assign burst_final = (burst_beats == beats_left_r);

  // burst commands
  always_comb begin
    cmd_valid = 1'b0;
    cmd_addr = burst_addr_r;
    cmd_len = 4'(burst_beats - 1'b1);
    cmd_status = 1'b0;
    cmd_word = word_r;
    cmd_last_strb = burst_final ? frame_last_strb : '1;
    if (!drain) begin
      if (state_r == DMA_DATA) cmd_valid = 1'b1;
      if (state_r == DMA_STATUS) begin
        cmd_valid = 1'b1;
        cmd_addr = status_addr_r;
        cmd_len = 4'(DMA_STATUS_BEATS - 1);
        cmd_status = 1'b1;
        cmd_word = '0;
        cmd_last_strb = '1;
      end
    end
  end

  assign cmd_done = cmd_valid && cmd_ready;

  // record sequencer
  logic start_lost;
  logic take_cmp;

  assign lost_done = (state_r == DMA_IDLE) && lost_pend_r && lost_have_r && (oldest_r == lost_upto_r);
  assign start_lost = (state_r == DMA_IDLE) && lost_pend_r && lost_have_r && (oldest_r != lost_upto_r) &&
      i_cfg_enable && !drain && !closing;
  assign take_cmp = i_cmp_valid && o_cmp_ready;
  assign o_cmp_ready = dp_rst_n && (state_r == DMA_IDLE) && !lost_pend_r && i_cfg_enable && !drain &&
      !closing;
  assign commit = status_ok_r && !halted;

  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      state_r <= DMA_IDLE;
      lost_r <= 1'b0;
      pending_r <= '0;
      beats_left_r <= '0;
      word_r <= '0;
    end else begin
      if (cmd_done && !resp_valid) pending_r <= pending_r + 1'b1;
      else if (!cmd_done && resp_valid) pending_r <= pending_r - 1'b1;

      case (state_r)
        DMA_IDLE: begin
          if (take_cmp) begin
            lost_r  <= 1'b0;
            state_r <= DMA_SPACE;
          end else if (start_lost) begin
            lost_r  <= 1'b1;
            state_r <= DMA_SPACE;
          end
        end
        DMA_SPACE: begin
          if (ring_space && !drain && i_cfg_enable) begin
            state_r <= (!lost_r && cmp_r.has_data) ? DMA_DATA : DMA_STATUS;
          end
          beats_left_r <= frame_beats;
          word_r <= '0;
        end
        DMA_DATA: begin
          if (cmd_done) begin
            beats_left_r <= beats_left_r - burst_beats;
            word_r <= word_r + DEC_ADDR_W'(burst_beats);
            if (burst_final) state_r <= DMA_DATA_RESP;
          end
        end
        DMA_DATA_RESP: begin
          if ((pending_r == '0) && !halted) state_r <= DMA_STATUS;
        end
        DMA_STATUS: begin
          if (cmd_done) state_r <= DMA_STATUS_RESP;
        end
        DMA_STATUS_RESP: begin
          if (commit) state_r <= DMA_IDLE;
        end
        default: state_r <= DMA_IDLE;
      endcase
    end
  end

  // addresses of the current entry
  always_ff @(posedge i_clk) begin
    entry_addr_r <= {i_cfg_ring_base[ADDR_W-1:ENTRY_SHIFT], ENTRY_SHIFT'(0)} +
        ADDR_W'({wr_idx_r, ENTRY_SHIFT'(0)});
    if (state_r == DMA_SPACE) begin
      burst_addr_r  <= entry_addr_r + ADDR_W'(FRAME_OFFSET);
      status_addr_r <= entry_addr_r + ADDR_W'(STATUS_OFFSET);
    end else if ((state_r == DMA_DATA) && cmd_done) begin
      burst_addr_r <= burst_addr_r + ADDR_W'({burst_beats, 4'd0});
    end
  end

  // completion and status record
  always_ff @(posedge i_clk) begin
    if (take_cmp) cmp_r <= i_cmp;
    if (state_r == DMA_SPACE) status_r <= lost_r ? lost_image(oldest_r) : status_image(cmp_r);
  end

  // lost-to-reset range
  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      lost_have_r <= 1'b0;
    end else if (lost_pend_r && !lost_have_r && i_lost_valid) begin
      lost_have_r <= 1'b1;
      lost_upto_r <= i_lost_upto;
    end
  end

  // halt and buffer return
  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      halt_err_r   <= 1'b0;
      free_valid_r <= 1'b0;
    end else begin
      halt_err_r   <= halt_err_r || (resp_valid && resp_err);
      free_valid_r <= commit && (state_r == DMA_STATUS_RESP) && !lost_r && cmp_r.has_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (commit) free_buf_r <= cmp_r.decbuf;
  end

  assign o_busy = (state_r != DMA_IDLE);
  assign o_halted = halted;
  assign o_ev_axi_err = ev_axi_err_r;
  assign o_ev_record = ev_record_r;
  // the datapath reset hands every decision buffer back to the iteration controller, so a return
  // that falls in its first cycle is dropped
  assign o_dec_free_valid = free_valid_r && dp_rst_n;
  assign o_dec_free_buf = free_buf_r;

  // status write in flight, kept through the soft reset because a response that returns before
  // the datapath reset is released still completes its record. A beat sent with its strobes
  // cleared leaves the record unwritten, and the release drops whatever is still owed.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_owed_r <= 1'b0;
      status_cut_r  <= 1'b0;
      status_ok_r   <= 1'b0;
    end else begin
      if (dp_rst_n && cmd_done && cmd_status) status_owed_r <= 1'b1;
      else if (resp_live || (dp_rst_n && (state_r != DMA_STATUS_RESP))) status_owed_r <= 1'b0;

      if (dp_rst_n && cmd_done && cmd_status) status_cut_r <= 1'b0;
      else if (status_owed_r && w_cleared) status_cut_r <= 1'b1;

      status_ok_r <= status_owed_r && !status_cut_r && resp_live && !resp_live_err;
    end
  end

  assign closing = status_owed_r || status_ok_r;

  // ring index, oldest unreported number, events and the lost-record flag outlive the soft reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_idx_r <= '0;
      oldest_r <= '0;
      lost_pend_r <= 1'b0;
      ev_record_r <= 1'b0;
      ev_axi_err_r <= 1'b0;
    end else begin
      ev_record_r  <= commit;
      ev_axi_err_r <= resp_live_err;
      if (commit) begin
        wr_idx_r <= wr_idx_next;
        oldest_r <= oldest_r + 1'b1;
      end
      if (i_soft_req) lost_pend_r <= 1'b1;
      else if (lost_done) lost_pend_r <= 1'b0;
    end
  end

  assign o_ring_wr_idx = wr_idx_r;
  assign o_oldest_unreported = oldest_r;

  apz_dma_wr #(
      .W_AHEAD  (W_AHEAD),
      .OWED_W   (OWED_W),
      .OWED_MAX (OWED_MAX),
      .AXI_ID   (AXI_ID),
      .AXI_CACHE(AXI_CACHE),
      .AXI_PROT (AXI_PROT)
  ) u_wr (
      .i_clk          (i_clk),
      .i_rst_n        (dp_rst_n),
      .i_drain        (drain),
      .i_owed         (owed),
      .i_cmd_valid    (cmd_valid),
      .o_cmd_ready    (cmd_ready),
      .i_cmd_addr     (cmd_addr),
      .i_cmd_len      (cmd_len),
      .i_cmd_status   (cmd_status),
      .i_cmd_buf      (cmp_r.decbuf),
      .i_cmd_word     (cmd_word),
      .i_cmd_last_strb(cmd_last_strb),
      .i_status_data  (status_r),
      .o_dec_rd_valid (o_dec_rd_valid),
      .o_dec_rd_buf   (o_dec_rd_buf),
      .o_dec_rd_word  (o_dec_rd_word),
      .i_dec_rd_data  (i_dec_rd_data),
      .o_m_awvalid    (o_m_awvalid),
      .i_m_awready    (i_m_awready),
      .o_m_awaddr     (o_m_awaddr),
      .o_m_awlen      (o_m_awlen),
      .o_m_awsize     (o_m_awsize),
      .o_m_awburst    (o_m_awburst),
      .o_m_awid       (o_m_awid),
      .o_m_awcache    (o_m_awcache),
      .o_m_awprot     (o_m_awprot),
      .o_m_wvalid     (o_m_wvalid),
      .i_m_wready     (i_m_wready),
      .o_m_wdata      (o_m_wdata),
      .o_m_wstrb      (o_m_wstrb),
      .o_m_wlast      (o_m_wlast),
      .o_aw_done      (aw_done),
      .o_wlast_done   (wlast_done),
      .o_w_cleared    (w_cleared),
      .o_drained      (o_drained)
  );

  apz_dma_resp #(
      .OWED_W  (OWED_W),
      .OWED_MAX(OWED_MAX)
  ) u_resp (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_dp_rst_n         (i_dp_rst_n),
      .i_cfg_bresp_timeout(i_cfg_bresp_timeout),
      .i_aw_done          (aw_done),
      .i_wlast_done       (wlast_done),
      .i_m_bvalid         (i_m_bvalid),
      .o_m_bready         (o_m_bready),
      .i_m_bresp          (i_m_bresp),
      .i_m_bid            (i_m_bid),
      .o_resp_valid       (resp_valid),
      .o_resp_err         (resp_err),
      .o_resp_live        (resp_live),
      .o_resp_live_err    (resp_live_err),
      .o_owed             (owed),
      .o_timed_out        (timed_out),
      .o_ev_timeout       (o_ev_timeout)
  );

  generate
    if (!PARAMS_OK) begin : g_params_bad
      $error("apz_dma: build parameters out of range");
    end
  endgenerate

`ifndef SYNTHESIS
  logic             rst_n_prev_r;
  logic             dp_rst_n_prev_r;
  logic             dp_rst_n_prev2_r;
  logic             drained_prev_r;
  logic             check_r;
  logic             commit_r;
  logic [IDX_W-1:0] wr_idx_prev_r;
  logic [IDX_W-1:0] wr_idx_next_prev_r;
  logic             reserved;
  logic             slave_stall;
  logic [      7:0] drain_work_r;

  // a drain sends at most W_AHEAD bursts of MAX_BURST beats, one address and one idle load
  localparam int unsigned DRAIN_LIMIT = W_AHEAD * MAX_BURST + 2;

  // the drain counts the cycles in which the slave holds nothing back
  assign slave_stall = (o_m_awvalid && !i_m_awready) || (o_m_wvalid && !i_m_wready);

  always_ff @(posedge i_clk) begin
    if (!dp_rst_n || !drain || o_drained) drain_work_r <= '0;
    else if (!slave_stall && drain_work_r != '1) drain_work_r <= drain_work_r + 1'b1;
  end

  // previous-cycle values
  always_ff @(posedge i_clk) begin
    rst_n_prev_r <= i_rst_n;
    if (!i_rst_n) begin
      dp_rst_n_prev_r  <= 1'b0;
      dp_rst_n_prev2_r <= 1'b0;
      drained_prev_r   <= 1'b0;
      check_r          <= 1'b0;
      commit_r         <= 1'b0;
    end else begin
      dp_rst_n_prev_r  <= i_dp_rst_n;
      dp_rst_n_prev2_r <= dp_rst_n_prev_r;
      drained_prev_r   <= o_drained;
      check_r          <= 1'b1;
      commit_r         <= commit;
    end
    wr_idx_prev_r      <= wr_idx_r;
    wr_idx_next_prev_r <= wr_idx_next;
  end

  // reserved ring entry
  assign reserved = (state_r == DMA_DATA) || (state_r == DMA_DATA_RESP) || (state_r == DMA_STATUS) ||
      (state_r == DMA_STATUS_RESP);

  a_cmp_order :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n) !take_cmp || (i_cmp.desc.seq == oldest_r))
  else $error("apz_dma: completion out of sequence order");

  a_record_order :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
    !commit || (status_r[0][REC_SEQ+:SEQ_W] == oldest_r))
  else $error("apz_dma: record written out of sequence order");

  a_bready_soft :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(rst_n_prev_r && (i_soft_req || !i_dp_rst_n)) || o_m_bready)
  else $error("apz_dma: bready low during a soft reset");

  a_dp_reset_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(dp_rst_n_prev_r && !i_dp_rst_n) || drained_prev_r)
  else $error("apz_dma: datapath reset before the write channels drained");

  // lost-to-reset records stop at the first number accepted after the soft reset
  a_lost_range :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
    !(commit && lost_r) || (lost_have_r && (oldest_r != lost_upto_r)))
  else $error("apz_dma: lost-to-reset record past the lost range");

  a_lost_first :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n) !take_cmp || !lost_pend_r)
  else $error("apz_dma: completion taken before the lost-to-reset records");

  a_drain_bound :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
    !drain || o_drained || (drain_work_r <= 8'(DRAIN_LIMIT)))
  else $error("apz_dma: drain longer than its bound of unstalled cycles");

  a_status_after_frame :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n) (state_r != DMA_STATUS) || (pending_r == '0))
  else $error("apz_dma: status record started with frame responses outstanding");

  // ring index
  a_ring_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !check_r || (wr_idx_r == (commit_r ? wr_idx_next_prev_r : wr_idx_prev_r)))
  else $error("apz_dma: ring write index moved without a committed record");

  a_ring_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_cfg_enable || (wr_idx_r < i_cfg_ring_entries))
  else $error("apz_dma: ring write index past the ring size");

  a_ring_reserved :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n) !reserved || (wr_idx_next != i_cfg_ring_rd_idx))
  else $error("apz_dma: ring entry written while the ring is full");

  a_record_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !check_r || (o_ev_record == commit_r))
  else $error("apz_dma: record committed without its record event");

  a_status_resp_one :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
    (state_r != DMA_STATUS_RESP) || (pending_r <= OWED_W'(1)))
  else $error("apz_dma: status record waits on more than its own response");

  a_status_cut :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
    !(status_cut_r && (state_r == DMA_STATUS_RESP)) || lost_pend_r || halted)
  else $error("apz_dma: status write cut with no drain");

  a_status_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !closing || ((status_r[0][REC_SEQ+:SEQ_W] == oldest_r) && (wr_idx_next != i_cfg_ring_rd_idx)))
  else $error("apz_dma: status write in flight for a record other than the oldest");

  a_status_owed :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
    !status_owed_r || (state_r == DMA_STATUS_RESP) || (state_r == DMA_IDLE))
  else $error("apz_dma: status write in flight outside its record");

  a_status_steps :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n) (state_r != DMA_STATUS_RESP) || halted ||
      ((status_owed_r == (pending_r == OWED_W'(1))) &&
       (status_ok_r == ((pending_r == '0) && !status_cut_r))))
  else $error("apz_dma: status write out of step with its response");

  // a status write outlives its record only into the two cycles after the datapath reset
  a_status_window :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
    !(closing && (state_r == DMA_IDLE)) || !(dp_rst_n_prev_r && dp_rst_n_prev2_r))
  else $error("apz_dma: status write in flight with no record");

  a_status_ok :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n) !status_ok_r ||
      (((state_r == DMA_STATUS_RESP) || (state_r == DMA_IDLE)) && (pending_r == '0)))
  else $error("apz_dma: status response outside its record");

  a_free_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_dec_free_valid || (commit_r && dp_rst_n_prev_r && dp_rst_n))
  else $error("apz_dma: decision buffer returned across a datapath reset");

  a_ring_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !commit || (wr_idx_next != i_cfg_ring_rd_idx))
  else $error("apz_dma: ring write index passed the read index");

  // outstanding responses
  a_pending_overflow :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
    !(cmd_done && !resp_valid) || (pending_r != '1))
  else $error("apz_dma: outstanding response count overflow");

  a_pending_underflow :
  assert property (@(posedge i_clk) disable iff (!dp_rst_n)
    !(resp_valid && !cmd_done) || (pending_r != '0))
  else $error("apz_dma: response without an outstanding burst");
`endif

endmodule
