module apz_drain_formal
  import apz_pkg::*;
  import apz_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic        i_cfg_enable,
    input logic [39:0] i_cfg_ring_base,
    input logic [15:0] i_cfg_ring_entries,
    input logic [15:0] i_cfg_ring_rd_idx,
    input logic [31:0] i_cfg_bresp_timeout,

    input logic                        i_cmp_valid,
    input cw_result_t                  i_cmp,
    input logic       [DEC_WORD_W-1:0] i_dec_rd_data,

    input logic     i_push,
    input job_cfg_t i_push_job,
    input logic     i_flush,
    input logic     i_abort,
    input job_t     i_abort_id,
    input logic     i_soft_start,
    input logic     i_desc_take,

    input logic       i_m_awready,
    input logic       i_m_wready,
    input logic       i_m_bvalid,
    input logic [1:0] i_m_bresp,
    input logic [3:0] i_m_bid
);

  localparam int unsigned OWED_MAX = 8;
  localparam int unsigned W_AHEAD = 4;
  localparam int unsigned OUT_W = 5;
  localparam int unsigned MAX_BURST = 16;
  localparam int unsigned DP_RST_CYCLES = 4;
  localparam int unsigned DRAIN_LIMIT = apz_soft_bound_pkg::drain_limit(W_AHEAD, MAX_BURST);
  localparam int unsigned SOFT_LIMIT = apz_soft_bound_pkg::soft_limit(
      W_AHEAD, MAX_BURST, DP_RST_CYCLES
  );

  // sizes copied from the dma, and the datapath reset length that the job manager steps assume
  always_comb
    f_sizes :
    assert (OWED_MAX == u_dma.OWED_MAX && W_AHEAD == u_dma.W_AHEAD && MAX_BURST == u_dma.MAX_BURST &&
        u_job.DP_RST_CYCLES == DP_RST_CYCLES);

  logic        [          15:0] ring_wr_idx;
  logic                         cmp_ready;
  logic                         dec_rd_valid;
  decbuf_t                      dec_rd_buf;
  logic        [DEC_ADDR_W-1:0] dec_rd_word;
  logic                         dec_free_valid;
  decbuf_t                      dec_free_buf;
  logic                         drained;
  seq_t                         oldest;
  logic                         awvalid;
  logic        [          39:0] awaddr;
  logic        [           7:0] awlen;
  logic        [           2:0] awsize;
  logic        [           1:0] awburst;
  logic        [           3:0] awid;
  logic        [           3:0] awcache;
  logic        [           2:0] awprot;
  logic                         wvalid;
  logic        [         127:0] wdata;
  logic        [          15:0] wstrb;
  logic                         wlast;
  logic                         bready;
  logic                         halted;
  logic                         ev_record;
  logic                         ev_axi_err;
  logic                         ev_timeout;

  // job manager
  logic                         push_ready;
  job_status_t                  status;
  logic                         ev_job_end;
  logic                         ev_soft_done;
  logic                         desc_valid;
  desc_t                        desc;
  logic                         abort;
  job_t                         abort_job;
  logic                         soft_req;
  logic                         lost_valid;
  seq_t                         lost_upto;
  logic                         job_dp_rst_n;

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
      .o_dp_rst_n    (job_dp_rst_n)
  );

  apz_dma u_dma (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_dp_rst_n         (job_dp_rst_n),
      .i_cfg_enable       (i_cfg_enable),
      .i_cfg_ring_base    (i_cfg_ring_base),
      .i_cfg_ring_entries (i_cfg_ring_entries),
      .i_cfg_ring_rd_idx  (i_cfg_ring_rd_idx),
      .i_cfg_bresp_timeout(i_cfg_bresp_timeout),
      .o_ring_wr_idx      (ring_wr_idx),
      .i_cmp_valid        (i_cmp_valid),
      .o_cmp_ready        (cmp_ready),
      .i_cmp              (i_cmp),
      .o_dec_rd_valid     (dec_rd_valid),
      .o_dec_rd_buf       (dec_rd_buf),
      .o_dec_rd_word      (dec_rd_word),
      .i_dec_rd_data      (i_dec_rd_data),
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

  // completions and register requests
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (i_cmp_valid) assume (i_cmp.desc.seq == oldest);
    if (i_push)
      assume (push_ready && i_push_job.iter_limit != '0 && i_push_job.iter_limit <= ITER_W'(ITER_LIMIT_MAX));
    if (i_desc_take) assume (desc_valid);
  end

  // invariants for the induction step
  logic             dp_rst_n;
  logic [OUT_W-1:0] in_flight;
  logic             reserved;

  assign dp_rst_n = i_rst_n && job_dp_rst_n;
  assign in_flight = OUT_W'(u_dma.u_wr.u_aw_cmd.count_r) + OUT_W'(u_dma.u_wr.awvalid_r) +
      u_dma.u_resp.owed_r - u_dma.u_resp.stale_r + OUT_W'(u_dma.resp_valid);
  assign reserved = u_dma.state_r inside {DMA_DATA, DMA_DATA_RESP, DMA_STATUS, DMA_STATUS_RESP};

  always_comb begin
    if (started_r && i_rst_n) begin
      f_slave_owed : assert (aw_open == u_dma.u_resp.owed_r && w_open == u_dma.u_resp.due_r);
      f_owed_room : assert (u_dma.u_resp.owed_r + OUT_W'(u_dma.u_wr.awvalid_r) <= OUT_W'(OWED_MAX));
      f_wq_room : assert (u_dma.u_wr.wq_count + 3'(u_dma.u_wr.awvalid_r) <= 3'(W_AHEAD));
      f_due :
      assert (u_dma.u_resp.owed_r - u_dma.u_resp.due_r ==
          OUT_W'(u_dma.u_wr.wq_count) + OUT_W'(u_dma.u_wr.wvalid_r && u_dma.u_wr.wlast_r));
      f_data_room :
      assert (4'(u_dma.u_wr.data_count) + 4'(u_dma.u_wr.inflight) <= 4'(DEC_RD_LAT + 4));
      f_wr_range : assert (ring_wr_idx < i_cfg_ring_entries);
      if (dp_rst_n) begin
        f_pending : assert (u_dma.pending_r == in_flight);
        if (u_dma.state_r inside {DMA_IDLE, DMA_SPACE, DMA_STATUS})
          f_pending_idle : assert (u_dma.pending_r == '0);
        if (u_dma.state_r != DMA_IDLE && !u_dma.lost_r)
          f_cmp_seq : assert (u_dma.cmp_r.desc.seq == oldest);
        if (reserved) f_status_seq : assert (u_dma.status_r[0][SEQ_W-1:0] == oldest);
        if (u_dma.state_r != DMA_IDLE && u_dma.lost_r)
          f_lost_live : assert (u_dma.lost_have_r && u_dma.lost_upto_r != oldest);
      end
    end
  end

  // work left in a drain, in cycles in which the slave stalls neither channel: one a beat
  // (every burst counted at MAX_BURST beats), one for the address and one for an idle load
  logic [7:0] phi;
  logic       load_gap;
  logic [7:0] soft_work_r;

  assign load_gap = !u_dma.u_wr.wvalid_r && (u_dma.u_wr.wq_valid || u_dma.u_wr.awvalid_r);
  assign phi = 8'(u_dma.u_wr.wvalid_r) + 8'(MAX_BURST) * 8'(u_dma.u_wr.wq_count) -
      (u_dma.u_wr.wq_valid ? 8'(u_dma.u_wr.w_beat_r) : 8'd0) +
      8'(MAX_BURST + 1) * 8'(u_dma.u_wr.awvalid_r) + 8'(load_gap);

  // soft reset cycles in which the slave stalls neither channel
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || u_job.soft_state_r == SOFT_IDLE) soft_work_r <= '0;
    else if (!u_dma.slave_stall) soft_work_r <= soft_work_r + 1'b1;
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      f_soft_bound : assert (soft_work_r <= 8'(SOFT_LIMIT));

      // job manager steps
      case (u_job.soft_state_r)
        SOFT_STOP:
        f_soft_stop :
        assert (u_job.soft_fixed_r == 4'd0 && u_job.hold_r == '0 && !u_job.dp_hold_r &&
            soft_work_r == '0);
        SOFT_DRAIN: begin
          f_soft_drain :
          assert (u_job.soft_fixed_r == 4'd1 && u_job.hold_r == '0 && !u_job.dp_hold_r);
          f_drain_work : assert (soft_work_r <= 8'd1 + u_dma.drain_work_r);
        end
        SOFT_HOLD: begin
          f_soft_hold :
          assert (u_job.soft_fixed_r == 4'd1 + 4'(u_job.hold_r) && u_job.dp_hold_r &&
              u_job.hold_run_r == 3'(u_job.hold_r) && u_job.dp_hold_prev_r == (u_job.hold_r != '0));
          f_hold_work : assert (soft_work_r <= 8'(DRAIN_LIMIT + 2) + 8'(u_job.hold_r));
        end
        SOFT_LOST: begin
          f_soft_lost :
          assert (u_job.soft_fixed_r == 4'd5 && u_job.hold_r == '0 && !u_job.dp_hold_r &&
              u_job.dp_hold_prev_r && u_job.hold_run_r == 3'd4);
          f_lost_work : assert (soft_work_r <= 8'(DRAIN_LIMIT + 6));
        end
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

      // write engine during a drain
      if (!u_dma.u_wr.wq_valid)
        f_beat_idle :
        assert (u_dma.u_wr.w_beat_r == '0);
        else f_beat_range : assert (u_dma.u_wr.w_beat_r <= u_dma.u_wr.wq_len);
      f_phi_max : assert (phi <= 8'(DRAIN_LIMIT));
      if (dp_rst_n && u_dma.drain)
        f_drain_phi : assert (u_dma.drain_work_r + phi <= 8'(DRAIN_LIMIT));
      if (dp_rst_n && !u_dma.drain) f_drain_idle : assert (u_dma.drain_work_r == '0);
    end
  end

`ifdef SLAVE_FAIR
  // a slave that accepts every address and every beat within SLAVE_WAIT cycles of its offer
  localparam int unsigned SLAVE_WAIT = 2;
  localparam int unsigned DRAIN_FAIR = (SLAVE_WAIT + 1) * DRAIN_LIMIT;
  localparam int unsigned SOFT_FAIR = apz_soft_bound_pkg::soft_fair(
      W_AHEAD, MAX_BURST, DP_RST_CYCLES, SLAVE_WAIT
  );

  logic [1:0] aw_wait_r;
  logic [1:0] w_wait_r;
  logic [9:0] psi;
  logic [9:0] drain_total_r;
  logic [9:0] soft_total_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_wait_r <= '0;
      w_wait_r  <= '0;
    end else begin
      aw_wait_r <= (awvalid && !i_m_awready) ? aw_wait_r + 1'b1 : '0;
      w_wait_r  <= (wvalid && !i_m_wready) ? w_wait_r + 1'b1 : '0;
    end
    if (!dp_rst_n || !u_dma.drain || drained) drain_total_r <= '0;
    else drain_total_r <= drain_total_r + 1'b1;
    if (!i_rst_n || u_job.soft_state_r == SOFT_IDLE) soft_total_r <= '0;
    else soft_total_r <= soft_total_r + 1'b1;
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      if (aw_wait_r == 2'(SLAVE_WAIT)) assume (!awvalid || i_m_awready);
      if (w_wait_r == 2'(SLAVE_WAIT)) assume (!wvalid || i_m_wready);
    end
  end

  // each unit of drain work costs at most SLAVE_WAIT + 1 cycles, less what was waited already
  assign psi = 10'(SLAVE_WAIT + 1) * 10'(phi) - 10'(aw_wait_r) - 10'(w_wait_r);

  always_comb begin
    if (started_r && i_rst_n) begin
      f_soft_fair : assert (soft_total_r <= 10'(SOFT_FAIR));
      f_aw_wait : assert (aw_wait_r <= 2'(SLAVE_WAIT) && (awvalid || aw_wait_r == '0));
      f_w_wait : assert (w_wait_r <= 2'(SLAVE_WAIT) && (wvalid || w_wait_r == '0));
      if (dp_rst_n && u_dma.drain)
        f_drain_psi : assert (11'(drain_total_r) + 11'(psi) <= 11'(DRAIN_FAIR));
      if (dp_rst_n && !u_dma.drain) f_drain_total_idle : assert (drain_total_r == '0);
      case (u_job.soft_state_r)
        SOFT_STOP: f_stop_total : assert (soft_total_r == '0);
        SOFT_DRAIN: f_drain_total : assert (soft_total_r <= 10'd1 + drain_total_r);
        SOFT_HOLD: f_hold_total : assert (soft_total_r <= 10'(DRAIN_FAIR + 2) + 10'(u_job.hold_r));
        SOFT_LOST: f_lost_total : assert (soft_total_r <= 10'(DRAIN_FAIR + 6));
        default: ;
      endcase
    end
  end
`endif

endmodule
