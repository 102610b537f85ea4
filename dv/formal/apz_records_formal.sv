module apz_records_formal
  import apz_pkg::*;
  import apz_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // register requests
    input logic     i_cfg_enable,
    input logic     i_push,
    input job_cfg_t i_push_job,
    input logic     i_flush,
    input logic     i_abort,
    input job_t     i_abort_id,
    input logic     i_soft_start,

    // front end: descriptor takes and ready codewords
    input logic                   i_desc_take,
    input logic                   i_rdy_valid,
    input chbuf_t                 i_rdy_buf,
    input desc_t                  i_rdy_desc,
    input logic   [OVF_CNT_W-1:0] i_rdy_ovf_count,
    input logic                   i_rdy_sync_lost,

    input logic     i_ch_ecc_sec,
    input logic     i_ch_ecc_ded,
    input chbuf_t   i_ch_ecc_buf,
    input logic     i_il_ecc_sec,
    input logic     i_il_ecc_ded,
    input slot_id_t i_il_ecc_slot,

    // sisos
    input logic i_in_busy,
    input logic i_in_done,
    input logic i_out_busy,
    input logic i_out_done,

    input logic                  i_dec_valid,
    input decbuf_t               i_dec_buf,
    input step_t                 i_dec_step,
    input logic    [N_OUTER-1:0] i_dec_bits,
    input logic    [N_OUTER-1:0] i_dec_use,
    input logic    [       31:0] i_wdog_cycles,

    // ring and axi slave
    input logic [39:0] i_cfg_ring_base,
    input logic [15:0] i_cfg_ring_entries,
    input logic [15:0] i_cfg_ring_rd_idx,
    input logic [31:0] i_cfg_bresp_timeout,

    input logic       i_m_awready,
    input logic       i_m_wready,
    input logic       i_m_bvalid,
    input logic [1:0] i_m_bresp,
    input logic [3:0] i_m_bid
);

  localparam int unsigned N_CTX = 4;
  localparam int unsigned FRONT_MAX = N_CHBUF;
  localparam int unsigned OUT_MAX = 16;
  localparam int unsigned OWED_MAX = 8;
  localparam int unsigned W_AHEAD = 4;
  localparam int unsigned OUT_W = 5;

  // sizes copied from the units, and the datapath reset length that the job manager steps assume
  always_comb
    f_sizes :
    assert (OWED_MAX == u_dma.OWED_MAX && W_AHEAD == u_dma.W_AHEAD && N_CTX == u_ctl.N_CTX &&
        u_job.DP_RST_CYCLES == 4);

  // job manager
  logic        push_ready;
  job_status_t status;
  logic        ev_job_end;
  logic        ev_soft_done;
  logic        desc_valid;
  desc_t       desc;
  logic        abort;
  job_t        abort_job;
  logic        soft_req;
  logic        drained;
  logic        lost_valid;
  seq_t        lost_upto;
  logic        dp_rst_n;

  apz_jobmgr u_job (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg_enable  (i_cfg_enable),
      .i_push        (i_push),
      .i_push_job    (i_push_job),
      .o_push_ready  (push_ready),
      .i_flush       (i_flush),
      .i_abort       (i_abort),
      .i_abort_id    (i_abort_id),
      .i_soft_start  (i_soft_start),
      .o_status      (status),
      .o_ev_job_end  (ev_job_end),
      .o_ev_soft_done(ev_soft_done),
      .o_desc_valid  (desc_valid),
      .o_desc        (desc),
      .i_desc_take   (i_desc_take),
      .o_abort       (abort),
      .o_abort_job   (abort_job),
      .o_soft_req    (soft_req),
      .i_drained     (drained),
      .o_lost_valid  (lost_valid),
      .o_lost_upto   (lost_upto),
      .o_dp_rst_n    (dp_rst_n)
  );

  // iteration controller
  logic                        rdy_ready;
  logic                        rel_valid;
  chbuf_t                      rel_buf;
  logic                        in_start;
  slot_id_t                    in_slot;
  chbuf_t                      in_buf;
  desc_t                       in_desc;
  logic                        in_first;
  logic                        in_cancel;
  logic                        out_start;
  slot_id_t                    out_slot;
  decbuf_t                     out_dec;
  desc_t                       out_desc;
  logic                        out_first;
  logic                        out_cancel;
  logic                        cmp_valid;
  logic                        cmp_ready;
  cw_result_t                  cmp;
  logic                        dec_rd_valid;
  decbuf_t                     dec_rd_buf;
  logic       [DEC_ADDR_W-1:0] dec_rd_word;
  logic       [DEC_WORD_W-1:0] dec_rd_data;
  logic                        dec_free_valid;
  decbuf_t                     dec_free_buf;
  logic                        wdog_stuck;
  logic                        idle;

  apz_iterctl u_ctl (
      .i_clk           (i_clk),
      .i_rst_n         (dp_rst_n),
      .i_rdy_valid     (i_rdy_valid),
      .o_rdy_ready     (rdy_ready),
      .i_rdy_buf       (i_rdy_buf),
      .i_rdy_desc      (i_rdy_desc),
      .i_rdy_ovf_count (i_rdy_ovf_count),
      .i_rdy_sync_lost (i_rdy_sync_lost),
      .o_rel_valid     (rel_valid),
      .o_rel_buf       (rel_buf),
      .i_ch_ecc_sec    (i_ch_ecc_sec),
      .i_ch_ecc_ded    (i_ch_ecc_ded),
      .i_ch_ecc_buf    (i_ch_ecc_buf),
      .i_il_ecc_sec    (i_il_ecc_sec),
      .i_il_ecc_ded    (i_il_ecc_ded),
      .i_il_ecc_slot   (i_il_ecc_slot),
      .o_in_start      (in_start),
      .o_in_slot       (in_slot),
      .o_in_buf        (in_buf),
      .o_in_desc       (in_desc),
      .o_in_first      (in_first),
      .o_in_cancel     (in_cancel),
      .i_in_busy       (i_in_busy),
      .i_in_done       (i_in_done),
      .o_out_start     (out_start),
      .o_out_slot      (out_slot),
      .o_out_dec       (out_dec),
      .o_out_desc      (out_desc),
      .o_out_first     (out_first),
      .o_out_cancel    (out_cancel),
      .i_out_busy      (i_out_busy),
      .i_out_done      (i_out_done),
      .i_dec_valid     (i_dec_valid),
      .i_dec_buf       (i_dec_buf),
      .i_dec_step      (i_dec_step),
      .i_dec_bits      (i_dec_bits),
      .i_dec_use       (i_dec_use),
      .o_cmp_valid     (cmp_valid),
      .i_cmp_ready     (cmp_ready),
      .o_cmp           (cmp),
      .i_dec_rd_valid  (dec_rd_valid),
      .i_dec_rd_buf    (dec_rd_buf),
      .i_dec_rd_word   (dec_rd_word),
      .o_dec_rd_data   (dec_rd_data),
      .i_dec_free_valid(dec_free_valid),
      .i_dec_free_buf  (dec_free_buf),
      .i_accept        (i_desc_take),
      .i_accept_job    (desc.job),
      .i_abort         (abort),
      .i_abort_job     (abort_job),
      .i_wdog_cycles   (i_wdog_cycles),
      .o_wdog_stuck    (wdog_stuck),
      .o_idle          (idle)
  );

  // output dma
  logic [ 15:0] ring_wr_idx;
  seq_t         oldest;
  logic         awvalid;
  logic [ 39:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic [  3:0] awid;
  logic [  3:0] awcache;
  logic [  2:0] awprot;
  logic         wvalid;
  logic [127:0] wdata;
  logic [ 15:0] wstrb;
  logic         wlast;
  logic         bready;
  logic         halted;
  logic         ev_record;
  logic         ev_axi_err;
  logic         ev_timeout;

  apz_dma u_dma (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_dp_rst_n         (dp_rst_n),
      .i_cfg_enable       (i_cfg_enable),
      .i_cfg_ring_base    (i_cfg_ring_base),
      .i_cfg_ring_entries (i_cfg_ring_entries),
      .i_cfg_ring_rd_idx  (i_cfg_ring_rd_idx),
      .i_cfg_bresp_timeout(i_cfg_bresp_timeout),
      .o_ring_wr_idx      (ring_wr_idx),
      .i_cmp_valid        (cmp_valid),
      .o_cmp_ready        (cmp_ready),
      .i_cmp              (cmp),
      .o_dec_rd_valid     (dec_rd_valid),
      .o_dec_rd_buf       (dec_rd_buf),
      .o_dec_rd_word      (dec_rd_word),
      .i_dec_rd_data      (dec_rd_data),
      .o_dec_free_valid   (dec_free_valid),
      .o_dec_free_buf     (dec_free_buf),
      .i_soft_req         (soft_req),
      .o_drained          (drained),
      .i_lost_valid       (lost_valid),
      .i_lost_upto        (lost_upto),
      .o_oldest_unreported(oldest),
      .o_m_awvalid        (awvalid),
      .i_m_awready        (i_m_awready),
      .o_m_awaddr         (awaddr),
      .o_m_awlen          (awlen),
      .o_m_awsize         (awsize),
      .o_m_awburst        (awburst),
      .o_m_awid           (awid),
      .o_m_awcache        (awcache),
      .o_m_awprot         (awprot),
      .o_m_wvalid         (wvalid),
      .i_m_wready         (i_m_wready),
      .o_m_wdata          (wdata),
      .o_m_wstrb          (wstrb),
      .o_m_wlast          (wlast),
      .i_m_bvalid         (i_m_bvalid),
      .o_m_bready         (bready),
      .i_m_bresp          (i_m_bresp),
      .i_m_bid            (i_m_bid),
      .o_busy             (),
      .o_halted           (halted),
      .o_ev_record        (ev_record),
      .o_ev_axi_err       (ev_axi_err),
      .o_ev_timeout       (ev_timeout)
  );

  // reset in the first cycle
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  // front end: an in-order queue from the descriptor take to the controller, flushed by the
  // datapath reset; base_r is the oldest codeword the front end or the controller still holds
  logic take_rdy;
  logic take_cmp;
  seq_t offer_seq_r;
  seq_t base_r;

  assign take_rdy = i_rdy_valid && rdy_ready;
  assign take_cmp = cmp_valid && cmp_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_seq_r <= '0;
      base_r      <= '0;
    end else if (!dp_rst_n) begin
      offer_seq_r <= u_job.seq_r;
      base_r      <= u_job.seq_r;
    end else begin
      if (take_rdy) offer_seq_r <= offer_seq_r + 1'b1;
      if (take_cmp) base_r <= base_r + 1'b1;
    end
  end

  // previous-cycle values
  logic   rdy_stall_r;
  desc_t  rdy_desc_q;
  chbuf_t rdy_buf_q;
  logic   rdy_sync_lost_q;
  logic   commit_q;
  seq_t   oldest_q;
  logic   hard_q;

  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      rdy_stall_r <= 1'b0;
    end else begin
      rdy_stall_r <= i_rdy_valid && !rdy_ready;
    end
    hard_q <= i_rst_n;
    if (!i_rst_n) commit_q <= 1'b0;
    else commit_q <= u_dma.commit;
    rdy_desc_q      <= i_rdy_desc;
    rdy_buf_q       <= i_rdy_buf;
    rdy_sync_lost_q <= i_rdy_sync_lost;
    oldest_q        <= oldest;
  end

  // siso pass control
  logic in_busy_q;
  logic in_done_q;
  logic out_busy_q;
  logic in_start_q;
  logic out_start_q;

  apz_siso_env u_siso_env (
      .i_clk        (i_clk),
      .i_rst_n      (dp_rst_n),
      .i_started    (started_r),
      .i_in_start   (in_start),
      .i_in_busy    (i_in_busy),
      .i_in_done    (i_in_done),
      .i_out_start  (out_start),
      .i_out_busy   (i_out_busy),
      .i_out_done   (i_out_done),
      .o_in_busy_q  (in_busy_q),
      .o_in_done_q  (in_done_q),
      .o_out_busy_q (out_busy_q),
      .o_in_start_q (in_start_q),
      .o_out_start_q(out_start_q)
  );

  // ring, slave and write responses owed
  logic [OUT_W-1:0] aw_open;
  logic [OUT_W-1:0] w_open;

  apz_dma_env #(
      .OUT_W(OUT_W)
  ) u_env (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_started         (started_r),
      .i_cfg_ring_entries(i_cfg_ring_entries),
      .i_cfg_ring_rd_idx (i_cfg_ring_rd_idx),
      .i_ring_wr_idx     (ring_wr_idx),
      .i_m_awvalid       (awvalid),
      .i_m_awready       (i_m_awready),
      .i_m_wvalid        (wvalid),
      .i_m_wready        (i_m_wready),
      .i_m_wlast         (wlast),
      .i_m_bvalid        (i_m_bvalid),
      .i_m_bready        (bready),
      .o_aw_open         (aw_open),
      .o_w_open          (w_open)
  );

  // lost-to-reset records of a finished soft reset still to be written
  logic lost_live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) lost_live_r <= 1'b0;
    else if (lost_valid) lost_live_r <= 1'b1;
    else if (u_dma.lost_done) lost_live_r <= 1'b0;
  end

  seq_t front_count;
  seq_t outstanding;

  assign front_count = u_job.seq_r - offer_seq_r;
  assign outstanding = u_job.seq_r - oldest;

  // environment
  always_comb begin
    if (!started_r) assume (!i_rst_n);

    // software
    if (i_push)
      assume (push_ready && i_push_job.iter_limit != '0 &&
                        i_push_job.iter_limit <= ITER_W'(ITER_LIMIT_MAX));

    // front end: holds at most N_CHBUF codewords and offers them in order
    if (i_desc_take) assume (desc_valid && front_count < seq_t'(FRONT_MAX));
    if (i_desc_take) assume (outstanding < seq_t'(OUT_MAX));
    if (i_rdy_valid) assume (dp_rst_n && front_count != '0 && i_rdy_desc.seq == offer_seq_r);
    // a codeword that lost sync gave its buffer back, and another codeword may hold it
    if (i_rdy_valid && !i_rdy_sync_lost)
      assume (int'(i_rdy_buf) < N_CHBUF && !u_ctl.rdy_buf_held);
    if (rdy_stall_r) begin
      assume (i_rdy_valid && i_rdy_desc == rdy_desc_q && i_rdy_buf == rdy_buf_q);
      assume (i_rdy_sync_lost == rdy_sync_lost_q);
    end

    // decisions only during an outer pass
    if (dp_rst_n && started_r) begin
      if (i_dec_valid) assume (u_ctl.outer_active_r && i_dec_buf == out_dec);
    end
    if (!dp_rst_n) assume (!i_in_busy && !i_out_busy && !i_dec_valid);
  end

  // invariants for the induction step
  logic                n_dma;
  logic [   OUT_W-1:0] in_flight;
  logic                reserved;
  logic [         1:0] offset    [N_CTX];
  logic [N_DECBUF-1:0] dma_holds;

  assign n_dma = (u_dma.state_r != DMA_IDLE) && !u_dma.lost_r;
  assign in_flight = OUT_W'(u_dma.u_wr.u_aw_cmd.count_r) + OUT_W'(u_dma.u_wr.awvalid_r) +
      u_dma.u_resp.owed_r - u_dma.u_resp.stale_r + OUT_W'(u_dma.resp_valid);
  assign reserved = u_dma.state_r inside {DMA_DATA, DMA_DATA_RESP, DMA_STATUS, DMA_STATUS_RESP};

  always_comb begin
    for (int i = 0; i < N_CTX; i++) offset[i] = 2'(i) - u_ctl.head_r;
    dma_holds = '0;
    if (n_dma && u_dma.cmp_r.has_data) dma_holds[u_dma.cmp_r.decbuf] = 1'b1;
    if (u_dma.free_valid_r) dma_holds[u_dma.free_buf_r] = 1'b1;
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      // axi write path, as in the dma proof
      f_slave_owed : assert (aw_open == u_dma.u_resp.owed_r && w_open == u_dma.u_resp.due_r);
      f_owed_room : assert (u_dma.u_resp.owed_r + OUT_W'(u_dma.u_wr.awvalid_r) <= OUT_W'(OWED_MAX));
      f_wq_room : assert (u_dma.u_wr.wq_count + 3'(u_dma.u_wr.awvalid_r) <= 3'(W_AHEAD));
      f_due :
      assert (u_dma.u_resp.owed_r - u_dma.u_resp.due_r ==
          OUT_W'(u_dma.u_wr.wq_count) + OUT_W'(u_dma.u_wr.wvalid_r && u_dma.u_wr.wlast_r));
      f_data_room :
      assert (4'(u_dma.u_wr.data_count) + 4'(u_dma.u_wr.inflight) <= 4'(DEC_RD_LAT + 4));
      f_wr_range : assert (ring_wr_idx < i_cfg_ring_entries);

      // job manager
      case (u_job.soft_state_r)
        SOFT_STOP:
        f_soft_stop : assert (u_job.soft_fixed_r == 4'd0 && u_job.hold_r == '0 && !u_job.dp_hold_r);
        SOFT_DRAIN:
        f_soft_drain :
        assert (u_job.soft_fixed_r == 4'd1 && u_job.hold_r == '0 && !u_job.dp_hold_r);
        SOFT_HOLD:
        f_soft_hold :
        assert (u_job.soft_fixed_r == 4'd1 + 4'(u_job.hold_r) && u_job.dp_hold_r &&
            u_job.hold_run_r == 3'(u_job.hold_r) && u_job.dp_hold_prev_r == (u_job.hold_r != '0));
        SOFT_LOST:
        f_soft_lost :
        assert (u_job.soft_fixed_r == 4'd5 && u_job.hold_r == '0 && !u_job.dp_hold_r &&
            u_job.dp_hold_prev_r && u_job.hold_run_r == 3'd4);
        SOFT_IDLE:
        f_soft_idle :
        assert ((u_job.soft_fixed_r == 4'd0 || u_job.soft_fixed_r == 4'd6) &&
            u_job.hold_r == '0 && !u_job.dp_hold_r && !u_job.dp_hold_prev_r);
        default: f_soft_state : assert (1'b0);
      endcase
      if (u_job.soft_state_r != SOFT_HOLD && u_job.soft_state_r != SOFT_LOST)
        f_hold_run : assert (u_job.hold_run_r == '0);
      if (u_job.soft_state_r != SOFT_IDLE && u_job.soft_state_r != SOFT_STOP)
        f_upto : assert (u_job.lost_upto_r == u_job.seq_r);
      if (u_job.soft_state_r != SOFT_IDLE) f_no_take : assert (!desc_valid);
      f_front : assert (front_count <= seq_t'(FRONT_MAX));
      f_outstanding : assert (outstanding <= seq_t'(OUT_MAX));
      f_base : assert (base_r - oldest <= outstanding);
      f_offer : assert (offer_seq_r - oldest <= outstanding);

      // the oldest unreported number moves by one with every record
      if (hard_q && commit_q) f_oldest_step : assert (oldest == oldest_q + 1'b1);
      if (hard_q && !commit_q) f_oldest_hold : assert (oldest == oldest_q);

      // a record is written only for an accepted codeword
      if (u_dma.commit) f_record_accepted : assert (outstanding != '0);

      // a status write that outlives the datapath reset belongs to the lost range
      if (u_dma.closing && u_dma.state_r == DMA_IDLE)
        f_closing_lost :
        assert (u_dma.lost_pend_r && u_job.lost_upto_r != oldest &&
            u_job.lost_upto_r - oldest <= outstanding);

      // every accepted, unreported codeword is in the front end, the controller, the dma or
      // the lost range, once and in order
      if (u_job.soft_state_r == SOFT_HOLD && u_job.hold_r != '0)
        f_hold_base : assert (base_r == u_job.seq_r && offer_seq_r == u_job.seq_r);
      if (!dp_rst_n) begin
      end else if (u_job.soft_state_r == SOFT_LOST) begin
        f_base_upto : assert (base_r == u_job.lost_upto_r && !n_dma);
      end else if (lost_live_r) begin
        f_lost_flags : assert (u_dma.lost_pend_r && u_dma.lost_have_r && !n_dma);
        f_base_lost : assert (base_r == u_dma.lost_upto_r);
        f_lost_range : assert (u_dma.lost_upto_r - oldest <= outstanding);
      end else begin
        f_base_dma : assert (base_r == oldest + seq_t'(n_dma));
      end
      if (u_dma.lost_pend_r && !lost_live_r)
        f_lost_pend : assert (u_job.soft_state_r inside {SOFT_DRAIN, SOFT_HOLD, SOFT_LOST});
      if (!u_dma.lost_pend_r) f_live_pend : assert (!lost_live_r);
      if (!lost_live_r) f_no_lost : assert (!u_dma.lost_r || u_dma.state_r == DMA_IDLE);

      if (dp_rst_n) begin
        f_pending : assert (u_dma.pending_r == in_flight);
        if (u_dma.state_r inside {DMA_IDLE, DMA_SPACE, DMA_STATUS})
          f_pending_idle : assert (u_dma.pending_r == '0);
        if (n_dma) f_cmp_seq : assert (u_dma.cmp_r.desc.seq == oldest);
        if (reserved) f_status_seq : assert (u_dma.status_r[0][SEQ_W-1:0] == oldest);
        if (u_dma.state_r != DMA_IDLE && u_dma.lost_r)
          f_lost_live : assert (u_dma.lost_have_r && u_dma.lost_upto_r != oldest);
        f_offer_count : assert (offer_seq_r == base_r + seq_t'(u_ctl.count_r));
        f_pend_count : assert (seq_t'(u_ctl.pend_count_r) == front_count);
        if (u_ctl.seq_known_r) begin
          f_rec_next : assert (u_ctl.rec_next_r == base_r);
          f_acc_next : assert (u_ctl.acc_next_r == offer_seq_r);
        end
        if (u_ctl.count_r != '0) f_seq_known : assert (u_ctl.seq_known_r);
        for (int i = 0; i < N_CTX; i++) begin
          if (u_ctl.live[i]) begin
            assert (u_ctl.ctx_r[i].desc.seq == base_r + seq_t'(offset[i]));
            assert (int'(u_ctl.ctx_r[i].dec) < N_DECBUF);
            if (!u_ctl.ctx_r[i].sync_lost) assert (int'(u_ctl.ctx_r[i].chbuf) < N_CHBUF);
            if (!u_ctl.ctx_r[i].bound)
              assert (u_ctl.ctx_r[i].state == CTX_DONE && !u_ctl.ctx_r[i].has_data);
            if (u_ctl.ctx_r[i].state == CTX_INNER)
              assert (u_ctl.inner_active_r && u_ctl.inner_ctx_r == 2'(i));
            if (u_ctl.ctx_r[i].state == CTX_OUTER)
              assert (u_ctl.outer_active_r && u_ctl.outer_ctx_r == 2'(i));
          end
        end
        if (u_ctl.inner_active_r)
          f_inner_live :
          assert (u_ctl.live[u_ctl.inner_ctx_r] && u_ctl.ctx_r[u_ctl.inner_ctx_r].state == CTX_INNER);
        if (rel_valid) f_rel_range : assert (int'(rel_buf) < N_CHBUF);
        f_dec_dma : assert (u_ctl.dec_dma_r == dma_holds);
        if (n_dma && u_dma.cmp_r.has_data) f_cmp_buf : assert (int'(u_dma.cmp_r.decbuf) < N_DECBUF);
        if (u_dma.free_valid_r) f_free_buf : assert (int'(u_dma.free_buf_r) < N_DECBUF);
        f_in_active :
        assert (u_ctl.inner_active_r == (in_start || in_start_q || (in_busy_q && !in_done_q)));
        f_out_active : assert (u_ctl.outer_active_r == (out_start || out_start_q || out_busy_q));
        f_ctx_count : assert (u_ctl.count_r <= 3'(N_CTX));
      end
    end
  end

  // reachability of both kinds of record
  always_comb begin
    if (started_r && i_rst_n) begin
      c_record : cover (u_dma.commit && !u_dma.lost_r);
      c_lost : cover (u_dma.commit && u_dma.lost_r);
    end
  end

`ifdef RECORD_RESPONSE
  // bounded response, in the environment above with no soft reset and with bounded neighbours
  localparam int unsigned ITER_MAX = ITER_LIMIT_MAX;
  localparam int unsigned PASS_MAX = 3;
  localparam int unsigned CRC_WAIT = 2;
  localparam int unsigned FRONT_WAIT = 4;
  localparam int unsigned RING_WAIT = 4;
  localparam int unsigned SLAVE_WAIT = 2;
  localparam int unsigned LEN_W = 4;
  localparam int unsigned FETCH_W = LEN_W + 1 + $bits(decbuf_t) + DEC_ADDR_W + DEC_WORD_W / 8;
  localparam int unsigned PHI_W = 12;
  localparam int unsigned AGE_W = 15;
  localparam int unsigned POS_MAX = 8;

  // cost of one address, beat or response, and of a beat still to be fetched
  localparam int unsigned XFER = SLAVE_WAIT + 1;
  localparam int unsigned RESP = SLAVE_WAIT + 2;
  localparam int unsigned FETCH = XFER + DEC_RD_LAT + 3;

  // record states
  localparam int unsigned K_STATUS_RESP = 1;
  localparam int unsigned K_STATUS = K_STATUS_RESP + 1;
  localparam int unsigned K_DATA_RESP = K_STATUS + 1;
  localparam int unsigned K_DATA = K_DATA_RESP + 1;
  localparam int unsigned K_SPACE = K_DATA + 2;
  localparam int unsigned FRAME_MAX = (DATA_BYTES_RATE23 + DEC_WORD_W / 8 - 1) / (DEC_WORD_W / 8);
  localparam int unsigned BURSTS_MAX = (FRAME_MAX + 15) / 16 + 1;
  localparam int unsigned DMA_MAX = K_SPACE + RING_WAIT + FETCH * (FRAME_MAX + 2) +
      (XFER + 2 + RESP) * BURSTS_MAX;

  // controller states of the oldest codeword
  localparam int unsigned PASS = PASS_MAX + 2;
  localparam int unsigned DONE_MAX = N_CTX + 1 + DMA_MAX;
  localparam int unsigned WAIT_IN_MAX = PASS + 1;
  localparam int unsigned WAIT_OUT_MAX = PASS + CRC_WAIT + 3;
  localparam int unsigned CHECK_MAX = CRC_WAIT + 2;
  localparam int unsigned LAST_OUT = WAIT_OUT_MAX + PASS + CHECK_MAX + DONE_MAX;
  localparam int unsigned ITER_COST = WAIT_IN_MAX + PASS + WAIT_OUT_MAX + PASS + CHECK_MAX;
  localparam int unsigned CTL_MAX = WAIT_IN_MAX + PASS + LAST_OUT + (ITER_MAX - 1) * ITER_COST;
  localparam int unsigned GAP_MAX = FRONT_WAIT + 2 + CTL_MAX;
  localparam int unsigned AGE_MAX = POS_MAX * GAP_MAX;

  // neighbour counters
  logic [2:0] in_len_r;
  logic [2:0] out_len_r;
  logic [1:0] out_end_r;
  logic [2:0] front_wait_r;
  logic [2:0] ring_wait_r;
  logic [1:0] aw_wait_r;
  logic [1:0] w_wait_r;
  logic [1:0] b_wait_r;
  logic       check_wait;

  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) begin
      in_len_r  <= '0;
      out_len_r <= '0;
      out_end_r <= '0;
    end else begin
      in_len_r  <= i_in_busy ? in_len_r + 1'b1 : '0;
      out_len_r <= i_out_busy ? out_len_r + 1'b1 : '0;
      if (u_ctl.outer_active_r || u_ctl.start_outer) out_end_r <= '0;
      else if (out_end_r != 2'(CRC_WAIT)) out_end_r <= out_end_r + 1'b1;
    end
    if (!i_rst_n) begin
      front_wait_r <= '0;
      ring_wait_r  <= '0;
      aw_wait_r    <= '0;
      w_wait_r     <= '0;
      b_wait_r     <= '0;
    end else begin
      front_wait_r <= (front_count != '0 && !i_rdy_valid) ? front_wait_r + 1'b1 : '0;
      ring_wait_r <= (u_env.rd_idx_q != u_env.wr_idx_q && i_cfg_ring_rd_idx == u_env.rd_idx_q) ?
          ring_wait_r + 1'b1 : '0;
      aw_wait_r <= (awvalid && !i_m_awready) ? aw_wait_r + 1'b1 : '0;
      w_wait_r <= (wvalid && !i_m_wready) ? w_wait_r + 1'b1 : '0;
      b_wait_r <= (w_open != '0 && !i_m_bvalid) ? b_wait_r + 1'b1 : '0;
    end
  end

  // channel buffers held by the controller
  seq_t held_count;

  always_comb begin
    held_count = '0;
    for (int b = 0; b < N_CHBUF; b++) held_count = held_count + seq_t'(u_ctl.chbuf_held[b]);
  end

  // a codeword waits for its crc while its outer pass is checked
  assign check_wait = u_ctl.live[u_ctl.outer_ctx_r] &&
      u_ctl.ctx_r[u_ctl.outer_ctx_r].state == CTX_CHECK && !u_ctl.crc_seen_r;

  always_comb begin
    assume (!i_soft_start);
    assume (i_cfg_enable);
    assume (i_m_bresp == 2'b00 && i_cfg_bresp_timeout == '0);
    if (i_push) assume (i_push_job.iter_limit <= ITER_W'(ITER_MAX));
    if (i_rdy_valid)
      assume (i_rdy_desc.iter_limit != '0 && i_rdy_desc.iter_limit <= ITER_W'(ITER_MAX));
    if (started_r && i_rst_n) begin
      // a pass ends within PASS_MAX busy cycles
      if (in_len_r == 3'(PASS_MAX)) assume (!i_in_busy);
      if (out_len_r == 3'(PASS_MAX)) assume (!i_out_busy);

      // the decision buffers report the crc of an outer pass within CRC_WAIT cycles of its end,
      // stay busy until then and are idle from then on until the next pass
      if (dp_rst_n && check_wait) begin
        assume (!u_ctl.dec_idle);
        if (out_end_r == 2'(CRC_WAIT))
          assume (u_ctl.crc_valid && u_ctl.crc_buf == u_ctl.ctx_r[u_ctl.outer_ctx_r].dec);
      end
      if (dp_rst_n && !check_wait && !u_ctl.outer_active_r && out_end_r == 2'(CRC_WAIT))
        assume (u_ctl.dec_idle);

      // the front end holds a channel buffer for every codeword it holds, and offers its oldest
      // codeword within FRONT_WAIT cycles
      if (i_desc_take) assume (front_count + held_count < seq_t'(N_CHBUF));
      if (front_wait_r == 3'(FRONT_WAIT) && front_count != '0) assume (i_rdy_valid);

      // software reads a written entry within RING_WAIT cycles
      if (ring_wait_r == 3'(RING_WAIT) && u_env.rd_idx_q != u_env.wr_idx_q)
        assume (i_cfg_ring_rd_idx != u_env.rd_idx_q);

      // the slave takes an address or beat, and answers a burst, within SLAVE_WAIT cycles
      if (aw_wait_r == 2'(SLAVE_WAIT)) assume (!awvalid || i_m_awready);
      if (w_wait_r == 2'(SLAVE_WAIT)) assume (!wvalid || i_m_wready);
      if (b_wait_r == 2'(SLAVE_WAIT) && w_open != '0) assume (i_m_bvalid);
    end
  end

  // remaining cycles of a siso pass, up to the first cycle without the pass
  function automatic logic [PHI_W-1:0] pass_left(input logic active, input logic start,
                                                 input logic busy, input logic [2:0] length);
    if (!active) return '0;
    if (start) return PHI_W'(PASS);
    if (busy) return PHI_W'(PASS_MAX + 1) - PHI_W'(length);
    return PHI_W'(1);
  endfunction

  logic [PHI_W-1:0] in_left;
  logic [PHI_W-1:0] out_left;

  assign in_left  = pass_left(u_ctl.inner_active_r, in_start, i_in_busy, in_len_r);
  assign out_left = pass_left(u_ctl.outer_active_r, out_start, i_out_busy, out_len_r);

  // write path of the record in progress
  logic [PHI_W-1:0] fetch_beats;
  logic [PHI_W-1:0] awq_beats;
  logic [PHI_W-1:0] wq_beats;
  logic [PHI_W-1:0] demand;
  logic [PHI_W-1:0] supply;
  logic [PHI_W-1:0] tag_cost;
  logic [PHI_W-1:0] frame_beats;
  logic [PHI_W-1:0] beats_new;
  logic [PHI_W-1:0] bursts_new;
  logic [PHI_W-1:0] phi_dma;
  logic [PHI_W-1:0] phi_ctl;
  logic [PHI_W-1:0] phi;
  logic             ring_full;

  always_comb begin
    fetch_beats = '0;
    for (int k = 0; k < 2; k++) begin
      if (1'(k - int'(u_dma.u_wr.u_fetch_cmd.rd_ptr_r)) < u_dma.u_wr.u_fetch_cmd.count_r)
        fetch_beats = fetch_beats + PHI_W'(u_dma.u_wr.u_fetch_cmd.entries_r[k][FETCH_W-1-:LEN_W]) + 1'b1;
    end
    fetch_beats = fetch_beats - PHI_W'(u_dma.u_wr.fetch_beat_r);
    awq_beats   = '0;
    for (int k = 0; k < 2; k++) begin
      if (1'(k - int'(u_dma.u_wr.u_aw_cmd.rd_ptr_r)) < u_dma.u_wr.u_aw_cmd.count_r)
        awq_beats = awq_beats + PHI_W'(u_dma.u_wr.u_aw_cmd.entries_r[k][LEN_W-1:0]) + 1'b1;
    end
    if (u_dma.u_wr.awvalid_r) awq_beats = awq_beats + PHI_W'(u_dma.u_wr.awlen_r) + 1'b1;
    wq_beats = '0;
    for (int k = 0; k < 4; k++) begin
      if (2'(k - int'(u_dma.u_wr.u_wq.rd_ptr_r)) < u_dma.u_wr.u_wq.count_r)
        wq_beats = wq_beats + PHI_W'(u_dma.u_wr.u_wq.entries_r[k]) + 1'b1;
    end
    wq_beats = wq_beats - PHI_W'(u_dma.u_wr.w_beat_r);
    demand   = awq_beats + wq_beats;
    supply   = fetch_beats + PHI_W'(u_dma.u_wr.inflight) + PHI_W'(u_dma.u_wr.data_count);
    tag_cost = '0;
    for (int k = 0; k <= DEC_RD_LAT; k++) begin
      if (u_dma.u_wr.tag_r[k].valid) tag_cost = tag_cost + PHI_W'(XFER + 2 + DEC_RD_LAT - k);
    end
  end

  assign ring_full = u_dma.wr_idx_next == i_cfg_ring_rd_idx;

  always_comb begin
    frame_beats = PHI_W'(u_dma.frame_beats);
    beats_new   = '0;
    bursts_new  = '0;
    case (u_dma.state_r)
      DMA_SPACE: begin
        if (u_dma.cmp_r.has_data) begin
          beats_new  = frame_beats;
          bursts_new = (frame_beats + PHI_W'(15)) >> 4;
        end
      end
      DMA_DATA: begin
        beats_new  = PHI_W'(u_dma.beats_left_r);
        bursts_new = (PHI_W'(u_dma.beats_left_r) + PHI_W'(15)) >> 4;
      end
      default: ;
    endcase
    if (u_dma.state_r inside {DMA_SPACE, DMA_DATA, DMA_DATA_RESP, DMA_STATUS}) begin
      beats_new  = beats_new + PHI_W'(2);
      bursts_new = bursts_new + 1'b1;
    end
    phi_dma = PHI_W'(FETCH) * (beats_new + fetch_beats) + tag_cost +
        PHI_W'(XFER + 1) * PHI_W'(u_dma.u_wr.data_count) +
        (u_dma.u_wr.wvalid_r ? PHI_W'(XFER) - PHI_W'(w_wait_r) : '0) +
        PHI_W'(XFER + 2) * bursts_new + PHI_W'(XFER + 1) * PHI_W'(u_dma.u_wr.u_aw_cmd.count_r) +
        (u_dma.u_wr.awvalid_r ? PHI_W'(XFER) - PHI_W'(aw_wait_r) : '0) +
        PHI_W'(RESP) * (bursts_new + PHI_W'(u_dma.u_wr.u_aw_cmd.count_r) +
        PHI_W'(u_dma.u_wr.awvalid_r) + PHI_W'(u_dma.u_resp.owed_r)) - PHI_W'(b_wait_r) +
        PHI_W'(u_dma.resp_valid);
    case (u_dma.state_r)
      DMA_SPACE:
      phi_dma = phi_dma + PHI_W'(K_SPACE) + (ring_full ? PHI_W'(RING_WAIT) - PHI_W'(ring_wait_r) : '0);
      DMA_DATA: phi_dma = phi_dma + PHI_W'(K_DATA);
      DMA_DATA_RESP: phi_dma = phi_dma + PHI_W'(K_DATA_RESP);
      DMA_STATUS: phi_dma = phi_dma + PHI_W'(K_STATUS);
      default: phi_dma = phi_dma + PHI_W'(K_STATUS_RESP);
    endcase
  end

  // oldest codeword in the controller
  logic  [PHI_W-1:0] rest;
  logic  [PHI_W-1:0] unreleased;
  logic  [PHI_W-1:0] check_left;
  logic  [      2:0] head_state;
  iter_t             head_iters;
  iter_t             head_limit;
  logic              head_rel;

  assign head_state = u_ctl.ctx_r[u_ctl.head_r].state;
  assign head_iters = u_ctl.ctx_r[u_ctl.head_r].iters;
  assign head_limit = u_ctl.ctx_r[u_ctl.head_r].desc.iter_limit;
  assign head_rel   = u_ctl.ctx_r[u_ctl.head_r].rel_pend;

  always_comb begin
    unreleased = '0;
    for (int i = 0; i < N_CTX; i++) begin
      if (2'(i) != u_ctl.head_r && !(u_ctl.live[i] && u_ctl.ctx_r[i].state == CTX_DONE &&
                                    !u_ctl.ctx_r[i].rel_pend))
        unreleased = unreleased + 1'b1;
    end
    // full iterations after the current one
    rest = (head_iters + 1'b1 >= head_limit) ? '0 :
        PHI_W'(head_limit - head_iters - 1'b1) * PHI_W'(ITER_COST);
    check_left = u_ctl.crc_seen_r ? PHI_W'(1) : PHI_W'(CRC_WAIT + 2) - PHI_W'(out_end_r);
    case (head_state)
      CTX_WAIT_INNER:
      phi_ctl = (in_left == '0 ? PHI_W'(1) : in_left + 1'b1) + PHI_W'(PASS + LAST_OUT) + rest;
      CTX_INNER: phi_ctl = in_left + PHI_W'(LAST_OUT) + rest;
      CTX_WAIT_OUTER:
      phi_ctl = (out_left == '0 ? PHI_W'(CRC_WAIT + 1 + 32'(check_wait)) - PHI_W'(out_end_r) :
          out_left + PHI_W'(CRC_WAIT + 3)) + PHI_W'(PASS + CHECK_MAX + DONE_MAX) + rest;
      CTX_OUTER: phi_ctl = out_left + PHI_W'(CHECK_MAX + DONE_MAX) + rest;
      CTX_CHECK: phi_ctl = check_left + PHI_W'(DONE_MAX) + rest;
      default: phi_ctl = (head_rel ? unreleased + 1'b1 : '0) + PHI_W'(1 + DMA_MAX);
    endcase
    if (n_dma) phi = phi_dma;
    else if (u_ctl.count_r != '0) phi = phi_ctl;
    else phi = PHI_W'(FRONT_WAIT + 1) - PHI_W'(front_wait_r) + PHI_W'(CTL_MAX);
  end

  // cycles since the last record while a codeword is unreported, and the age of each
  // unreported codeword by its place after the oldest
  logic [PHI_W-1:0] gap_r;
  logic [AGE_W-1:0] age_r  [POS_MAX];
  logic [AGE_W-1:0] age_nxt[POS_MAX];

  always_comb begin
    for (int i = 0; i < POS_MAX; i++) begin
      if (seq_t'(i) < outstanding && age_r[i] != '1) age_nxt[i] = age_r[i] + 1'b1;
      else age_nxt[i] = '0;
    end
    if (u_dma.commit) begin
      for (int i = 0; i < POS_MAX - 1; i++) age_nxt[i] = age_nxt[i+1];
      age_nxt[POS_MAX-1] = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r <= '0;
      for (int i = 0; i < POS_MAX; i++) age_r[i] <= '0;
    end else begin
      gap_r <= (u_dma.commit || outstanding == '0) ? '0 : gap_r + 1'b1;
      for (int i = 0; i < POS_MAX; i++) age_r[i] <= age_nxt[i];
    end
  end

  // every unreported codeword by its place, and the iteration state of every live codeword, with
  // a codeword in its crc check owning the outer siso bookkeeping
  logic age_ok;
  logic ctx_ok;

  always_comb begin
    age_ok = 1'b1;
    for (int i = 0; i < POS_MAX; i++) begin
      if (age_r[i] > AGE_W'(AGE_MAX)) age_ok = 1'b0;
      if (seq_t'(i) < outstanding) begin
        if (age_r[i] + AGE_W'((i + 1) * GAP_MAX) > AGE_W'(AGE_MAX) + AGE_W'(gap_r)) age_ok = 1'b0;
      end else if (age_r[i] != '0) begin
        age_ok = 1'b0;
      end
    end
    ctx_ok = 1'b1;
    for (int i = 0; i < N_CTX; i++) begin
      if (u_ctl.live[i]) begin
        if (u_ctl.ctx_r[i].state > CTX_DONE) ctx_ok = 1'b0;
        if (u_ctl.ctx_r[i].desc.iter_limit > ITER_W'(ITER_MAX)) ctx_ok = 1'b0;
        if (u_ctl.ctx_r[i].state != CTX_DONE &&
            u_ctl.ctx_r[i].iters >= u_ctl.ctx_r[i].desc.iter_limit)
          ctx_ok = 1'b0;
        if (u_ctl.ctx_r[i].state == CTX_CHECK &&
            (u_ctl.outer_ctx_r != 2'(i) || u_ctl.outer_active_r || out_start))
          ctx_ok = 1'b0;
      end
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      l_record_age : assert (age_r[0] < AGE_W'(AGE_MAX));

      // the simulation checker computes its bound by the same rules
      l_bound_rules :
      assert (DMA_MAX == apz_live_bound_pkg::record_limit(
          FRAME_MAX, 2, 16, DEC_RD_LAT, SLAVE_WAIT, SLAVE_WAIT, RING_WAIT
      ) && GAP_MAX == apz_live_bound_pkg::gap_limit(
          DMA_MAX, N_CTX, ITER_MAX, PASS_MAX, CRC_WAIT, FRONT_WAIT
      ) && AGE_MAX == apz_live_bound_pkg::age_limit(
          POS_MAX, GAP_MAX
      ));

      l_outstanding_pos : assert (outstanding <= seq_t'(POS_MAX));
      l_gap_range : assert (gap_r <= PHI_W'(GAP_MAX));
      if (outstanding != '0)
        l_gap_phi :
        assert (gap_r + phi <= PHI_W'(GAP_MAX));
        else l_gap_idle : assert (gap_r == '0);
      l_age_order : assert (age_ok);

      // neighbour counters
      l_in_len : assert (in_len_r <= 3'(PASS_MAX) && (in_busy_q || in_len_r == '0));
      l_out_len : assert (out_len_r <= 3'(PASS_MAX) && (out_busy_q || out_len_r == '0));
      l_aw_wait : assert (aw_wait_r <= 2'(SLAVE_WAIT) && (awvalid || aw_wait_r == '0));
      l_w_wait : assert (w_wait_r <= 2'(SLAVE_WAIT) && (wvalid || w_wait_r == '0));
      l_b_wait : assert (b_wait_r <= 2'(SLAVE_WAIT));
      l_ring_wait : assert (ring_wait_r <= 3'(RING_WAIT));
      l_front_wait : assert (front_wait_r <= 3'(FRONT_WAIT));
      l_front_room : assert (front_count + held_count <= seq_t'(N_CHBUF));
      if (u_ctl.outer_active_r) l_out_end : assert (out_end_r == '0);
      l_out_end_range : assert (out_end_r <= 2'(CRC_WAIT));

      // no soft reset and no halt
      l_no_soft : assert (u_job.soft_state_r == SOFT_IDLE && !u_dma.lost_pend_r && !lost_live_r);
      l_no_halt :
      assert (!u_dma.halt_err_r && !u_dma.u_resp.timed_out_r && !u_dma.resp_err);
      l_dp_run : assert (dp_rst_n && u_dma.u_resp.stale_r == '0);

      // write path
      l_beats : assert (demand == supply);
      if (u_dma.u_wr.wvalid_r && !u_dma.u_wr.wlast_r) l_beat_open : assert (u_dma.u_wr.wq_valid);
      if (u_dma.u_wr.u_fetch_cmd.count_r == '0)
        l_fetch_idle :
        assert (u_dma.u_wr.fetch_beat_r == '0);
        else l_fetch_range : assert (u_dma.u_wr.fetch_beat_r <= u_dma.u_wr.fetch_head.len);
      if (!u_dma.u_wr.wq_valid)
        l_beat_idle :
        assert (u_dma.u_wr.w_beat_r == '0);
        else l_beat_range : assert (u_dma.u_wr.w_beat_r <= u_dma.u_wr.wq_len);
      if (u_dma.state_r inside {DMA_IDLE, DMA_SPACE, DMA_STATUS})
        l_path_idle : assert (demand == '0 && !u_dma.u_wr.wvalid_r);
      if (u_dma.state_r == DMA_DATA)
        l_data_left : assert (u_dma.beats_left_r != '0 && u_dma.beats_left_r <= u_dma.frame_beats);
      if (u_dma.state_r inside {DMA_DATA_RESP, DMA_STATUS, DMA_STATUS_RESP})
        l_data_done : assert (u_dma.beats_left_r == '0 || !u_dma.cmp_r.has_data);

      l_ctx_iters : assert (ctx_ok);
    end
  end
`endif

endmodule
