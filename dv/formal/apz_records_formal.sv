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
    if (i_rdy_valid) assume (int'(i_rdy_buf) < N_CHBUF && !u_ctl.rdy_buf_held);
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
      u_dma.u_resp.owed_r - u_dma.u_resp.stale_r + OUT_W'(u_dma.u_resp.resp_valid_r);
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
            u_job.hold_run_r == 3'(u_job.hold_r) && u_job.hold_q == (u_job.hold_r != '0));
        SOFT_LOST:
        f_soft_lost :
        assert (u_job.soft_fixed_r == 4'd5 && u_job.hold_r == '0 && !u_job.dp_hold_r &&
            u_job.hold_q && u_job.hold_run_r == 3'd4);
        SOFT_IDLE:
        f_soft_idle :
        assert ((u_job.soft_fixed_r == 4'd0 || u_job.soft_fixed_r == 4'd6) &&
            u_job.hold_r == '0 && !u_job.dp_hold_r && !u_job.hold_q);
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
          f_rec_next : assert (u_ctl.rec_next_q == base_r);
          f_acc_next : assert (u_ctl.acc_next_q == offer_seq_r);
        end
        if (u_ctl.count_r != '0) f_seq_known : assert (u_ctl.seq_known_r);
        for (int i = 0; i < N_CTX; i++) begin
          if (u_ctl.live[i]) begin
            assert (u_ctl.ctx_r[i].desc.seq == base_r + seq_t'(offset[i]));
            assert (int'(u_ctl.ctx_r[i].dec) < N_DECBUF);
            assert (int'(u_ctl.ctx_r[i].chbuf) < N_CHBUF);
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

endmodule
