module apz_chbuf_formal
  import apz_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // front end into the channel store
    input logic                     i_cw_start,
    input logic                     i_sym_valid,
    input sym_t                     i_sym,
    input logic                     i_sym_cw_last,
    input logic     [OVF_CNT_W-1:0] i_sym_ovf_count,
    input ap_mask_t                 i_sym_absent,
    input logic                     i_ev_commit,
    input desc_t                    i_ev_desc,
    input logic                     i_ev_discard,
    input logic                     i_ev_lost,
    input logic                     i_cw_lost,
    input logic                     i_cw_discard,
    input logic                     i_inj_arm,
    input logic                     i_inj_double,

    // inner siso row reads
    input logic i_rd_valid,
    input row_t i_rd_row,

    input logic     i_il_ecc_sec,
    input logic     i_il_ecc_ded,
    input slot_id_t i_il_ecc_slot,

    input logic i_in_busy,
    input logic i_in_done,
    input logic i_out_busy,
    input logic i_out_done,

    input logic                  i_dec_valid,
    input decbuf_t               i_dec_buf,
    input step_t                 i_dec_step,
    input logic    [N_OUTER-1:0] i_dec_bits,
    input logic    [N_OUTER-1:0] i_dec_use,

    input logic                     i_cmp_ready,
    input logic                     i_dec_rd_valid,
    input decbuf_t                  i_dec_rd_buf,
    input logic    [DEC_ADDR_W-1:0] i_dec_rd_word,
    input logic                     i_dec_free_valid,
    input decbuf_t                  i_dec_free_buf,

    input logic        i_abort,
    input job_t        i_abort_job,
    input logic [31:0] i_wdog_cycles
);

  localparam int unsigned N_CTX = 4;
  localparam int unsigned REC_SLOTS = N_CHREC + N_CHDISCARD;

  // sizes copied from the controller and the channel store
  always_comb f_sizes : assert (N_CTX == u_ctl.N_CTX && REC_SLOTS == u_ch.REC_SLOTS);

  // channel store
  logic                        buf_free;
  logic                        rdy_valid;
  logic                        rdy_ready;
  chbuf_t                      rdy_buf;
  desc_t                       rdy_desc;
  logic       [ OVF_CNT_W-1:0] rdy_ovf_count;
  logic                        rdy_sync_lost;
  logic                        rel_valid;
  chbuf_t                      rel_buf;
  sym_t       [  ROW_SYMS-1:0] rd_sym;
  logic                        ch_ecc_sec;
  logic                        ch_ecc_ded;
  chbuf_t                      ch_ecc_buf;

  // iteration controller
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
  cw_result_t                  cmp;
  logic       [DEC_WORD_W-1:0] dec_rd_data;
  logic                        wdog_stuck;
  logic                        idle;

  apz_chstore u_ch (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cw_start     (i_cw_start),
      .i_sym_valid    (i_sym_valid),
      .i_sym          (i_sym),
      .i_sym_cw_last  (i_sym_cw_last),
      .i_sym_ovf_count(i_sym_ovf_count),
      .i_sym_absent   (i_sym_absent),
      .i_ev_commit    (i_ev_commit),
      .i_ev_desc      (i_ev_desc),
      .i_ev_discard   (i_ev_discard),
      .i_ev_lost      (i_ev_lost),
      .i_cw_lost      (i_cw_lost),
      .i_cw_discard   (i_cw_discard),
      .o_buf_free     (buf_free),
      .o_rdy_valid    (rdy_valid),
      .i_rdy_ready    (rdy_ready),
      .o_rdy_buf      (rdy_buf),
      .o_rdy_desc     (rdy_desc),
      .o_rdy_ovf_count(rdy_ovf_count),
      .o_rdy_sync_lost(rdy_sync_lost),
      .i_rel_valid    (rel_valid),
      .i_rel_buf      (rel_buf),
      .i_rd_valid     (i_rd_valid),
      .i_rd_buf       (in_buf),
      .i_rd_row       (i_rd_row),
      .o_rd_sym       (rd_sym),
      .i_inj_arm      (i_inj_arm),
      .i_inj_double   (i_inj_double),
      .o_ecc_sec      (ch_ecc_sec),
      .o_ecc_ded      (ch_ecc_ded),
      .o_ecc_buf      (ch_ecc_buf)
  );

  apz_iterctl u_ctl (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rdy_valid     (rdy_valid),
      .o_rdy_ready     (rdy_ready),
      .i_rdy_buf       (rdy_buf),
      .i_rdy_desc      (rdy_desc),
      .i_rdy_ovf_count (rdy_ovf_count),
      .i_rdy_sync_lost (rdy_sync_lost),
      .o_rel_valid     (rel_valid),
      .o_rel_buf       (rel_buf),
      .i_ch_ecc_sec    (ch_ecc_sec),
      .i_ch_ecc_ded    (ch_ecc_ded),
      .i_ch_ecc_buf    (ch_ecc_buf),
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
      .i_cmp_ready     (i_cmp_ready),
      .o_cmp           (cmp),
      .i_dec_rd_valid  (i_dec_rd_valid),
      .i_dec_rd_buf    (i_dec_rd_buf),
      .i_dec_rd_word   (i_dec_rd_word),
      .o_dec_rd_data   (dec_rd_data),
      .i_dec_free_valid(i_dec_free_valid),
      .i_dec_free_buf  (i_dec_free_buf),
      .i_accept        (i_ev_commit),
      .i_accept_job    (i_ev_desc.job),
      .i_abort         (i_abort),
      .i_abort_job     (i_abort_job),
      .i_wdog_cycles   (i_wdog_cycles),
      .o_wdog_stuck    (wdog_stuck),
      .o_idle          (idle)
  );

  // reset in the first cycle
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  // sequence numbers committed by the front end and offered to the controller
  logic take_rdy;
  seq_t commit_seq_r;
  seq_t offer_seq_r;

  assign take_rdy = rdy_valid && rdy_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_seq_r <= '0;
      offer_seq_r  <= '0;
    end else begin
      if (i_ev_commit) commit_seq_r <= commit_seq_r + 1'b1;
      if (take_rdy) offer_seq_r <= offer_seq_r + 1'b1;
    end
  end

  // siso pass control
  logic in_busy_q;
  logic in_done_q;
  logic out_busy_q;
  logic in_start_q;
  logic out_start_q;

  apz_siso_env u_siso_env (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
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

  // environment
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (i_rst_n && started_r) begin
      // Front end events, as the channel store requires them. A reservation needs a free buffer
      // and fewer than N_CHREC waiting codewords, and that it finds a free record slot is proved.
      if (i_cw_start) assume ((|u_ch.is_free) && int'(u_ch.accepted_count) < N_CHREC);
      if (i_sym_valid || i_ev_lost) assume (|u_ch.is_fill);
      if (i_ev_commit || i_ev_discard) assume (|u_ch.is_open);
      assume (!(i_ev_commit && i_ev_discard));
      if (i_ev_discard) assume (!u_ch.open_committed && u_ch.open_discarded);
      if (i_ev_commit) assume (i_ev_desc.seq == commit_seq_r && !u_ch.open_discarded);
      if (u_ch.wr_en && u_ch.row_r == row_t'(ROWS - 1)) assume (i_sym_cw_last);

      // a sync loss ends the codeword of the last reservation while it fills, ahead of its last
      // row, and its event follows the codeword's remaining symbols
      if (i_cw_lost) assume (!i_cw_start && u_ch.cur_live && u_ch.cur_fill && !u_ch.cur_lost);

      // the codeword after a sync loss is provisional or follows a marker, so the next loss of an
      // accepted codeword comes after the lost event of the last one
      if (i_cw_lost) assume (u_ch.draining == '0);
      if (i_ev_lost) assume (u_ch.fill_lost && !u_ch.fill_discard_held);
      if (u_ch.wr_en && i_sym_cw_last) assume (!u_ch.fill_lost || u_ch.fill_discard_held);
      if (u_ch.wr_en && u_ch.fill_lost && !u_ch.fill_discard_held)
        assume (u_ch.row_r != row_t'(ROWS - 1));

      // a discard concerns the last reservation before its commit, which holds its buffer unless
      // an input restart ended it ahead of its take, and its symbols may still run to the last row
      if (i_cw_discard)
        assume (!i_cw_start && !i_cw_lost && u_ch.cur_live && !u_ch.cur_discarded &&
          !u_ch.cur_committed && !(i_ev_commit && u_ch.open_rec == u_ch.cur_rec_r));

      // the ingest's pacing, at most N_CHDISCARD discards within the compressor's latency, so a
      // discard finds fewer than N_CHDISCARD discarded records still draining
      if (i_cw_discard) assume (int'(u_ch.discarded_count) < N_CHDISCARD);

      // the inner siso reads rows of its own pass while busy
      if (i_rd_valid) assume (i_in_busy && i_rd_row < row_t'(ROWS));

      // the dma reads and returns only decision buffers it holds
      if (i_dec_free_valid)
        assume (int'(i_dec_free_buf) < N_DECBUF && u_ctl.dec_dma_r[i_dec_free_buf]);
      if (i_dec_rd_valid) assume (int'(i_dec_rd_buf) < N_DECBUF && u_ctl.dec_dma_r[i_dec_rd_buf]);
      if (i_dec_valid) assume (u_ctl.outer_active_r && i_dec_buf == out_dec);
    end
  end

  // invariants for the induction step
  logic [2:0] waiting_older[REC_SLOTS];
  logic [2:0] waiting_count;
  logic [1:0] offset[N_CTX];
  logic [REC_SLOTS-1:0] committed_waiting;
  logic [REC_SLOTS-1:0] cur_oh;

  always_comb begin
    for (int i = 0; i < N_CTX; i++) offset[i] = 2'(i) - u_ctl.head_r;
    for (int r = 0; r < REC_SLOTS; r++) begin
      committed_waiting[r] = u_ch.live_r[r] && u_ch.committed_r[r];
    end
    cur_oh = REC_SLOTS'(1) << u_ch.cur_rec_r;
    waiting_count = '0;
    for (int r = 0; r < REC_SLOTS; r++) begin
      waiting_count = waiting_count + 3'(committed_waiting[r]);
      waiting_older[r] = '0;
      for (int o = 0; o < REC_SLOTS; o++) begin
        if (o != r && committed_waiting[o] && u_ch.older_r[o][r])
          waiting_older[r] = waiting_older[r] + 1'b1;
      end
    end
  end

  // aborts as the specification gives them, an abort of the job id between the commit of a
  // codeword and its take stops it
  logic [REC_SLOTS-1:0] ref_abort_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_abort_r <= '0;
    end else begin
      for (int r = 0; r < REC_SLOTS; r++) begin
        if (i_abort && committed_waiting[r] && u_ch.desc_r[r].job == i_abort_job)
          ref_abort_r[r] <= 1'b1;
      end
      if (i_ev_commit) ref_abort_r[u_ch.open_rec] <= 1'b0;
    end
  end

  always_comb begin
    if (i_rst_n && started_r) begin
      if (take_rdy)
        f_abort_exact :
        assert (u_ctl.rdy_abort == (ref_abort_r[u_ch.head_rec] ||
            (i_abort && rdy_desc.job == i_abort_job)));
    end
  end

  always_comb begin
    if (i_rst_n && started_r) begin
      // one owner a buffer: free, the front end (filling), the store (held) or the controller
      for (int b = 0; b < N_CHBUF; b++) begin
        assert ((u_ch.state_r[b] == BUF_BOUND) == u_ctl.chbuf_held[b]);
      end

      // record age is a strict order among waiting records, committed ones first, and the last
      // reservation is the youngest
      for (int r = 0; r < REC_SLOTS; r++) begin
        for (int o = 0; o < REC_SLOTS; o++) begin
          if (r != o && u_ch.live_r[r] && u_ch.live_r[o]) begin
            assert (u_ch.older_r[r][o] != u_ch.older_r[o][r]);
            if (u_ch.committed_r[r] && !u_ch.committed_r[o]) assert (u_ch.older_r[r][o]);
            if (u_ch.fill_r[o] && !u_ch.fill_r[r]) assert (u_ch.older_r[r][o]);
            if (cur_oh[o]) assert (u_ch.older_r[r][o]);
            for (int c = 0; c < REC_SLOTS; c++) begin
              if (c != r && c != o && u_ch.live_r[c] && u_ch.older_r[r][o] && u_ch.older_r[o][c])
                assert (u_ch.older_r[r][c]);
            end
          end
        end
        if (committed_waiting[r])
          assert (u_ch.desc_r[r].seq == offer_seq_r + seq_t'(waiting_older[r]));
      end
      f_row : assert (u_ch.row_r < row_t'(ROWS));
      f_discarded :
      assert ((u_ch.discarded_r & ~(u_ch.live_r & u_ch.lost_r & ~u_ch.committed_r)) == '0);
      f_discard_held : assert ((u_ch.discard_held_r & ~u_ch.discarded_r) == '0);
      f_commit_seq : assert (commit_seq_r == offer_seq_r + seq_t'(waiting_count));

      // the controller's accepted codewords, in the order of the channel store
      f_pend_count : assert (u_ctl.pend_count_r == waiting_count);
      for (int r = 0; r < REC_SLOTS; r++) begin
        if (committed_waiting[r]) begin
          assert (u_ctl.pend_job_r[waiting_older[r]] == u_ch.desc_r[r].job);
          assert (u_ctl.pend_abort_r[waiting_older[r]] == ref_abort_r[r]);
        end
      end

      // controller, as in its own proof
      if (rel_valid) f_rel_range : assert (int'(rel_buf) < N_CHBUF);
      for (int i = 0; i < N_CTX; i++) begin
        if (u_ctl.live[i]) begin
          assert (int'(u_ctl.ctx_r[i].dec) < N_DECBUF);
          assert (int'(u_ctl.ctx_r[i].chbuf) < N_CHBUF);
          assert (u_ctl.ctx_r[i].desc.seq == u_ctl.rec_next_r + seq_t'(offset[i]));
          if (!u_ctl.ctx_r[i].bound) assert (u_ctl.ctx_r[i].state == CTX_DONE);
          if (u_ctl.ctx_r[i].state == CTX_INNER)
            assert (u_ctl.inner_active_r && u_ctl.inner_ctx_r == 2'(i));
          if (u_ctl.ctx_r[i].state == CTX_OUTER)
            assert (u_ctl.outer_active_r && u_ctl.outer_ctx_r == 2'(i));
        end
      end
      f_in_active :
      assert (u_ctl.inner_active_r == (in_start || in_start_q || (in_busy_q && !in_done_q)));
      f_out_active : assert (u_ctl.outer_active_r == (out_start || out_start_q || out_busy_q));
      if (u_ctl.count_r != '0) f_seq_known : assert (u_ctl.seq_known_r);
      if (u_ctl.seq_known_r) begin
        f_seq_next : assert (u_ctl.acc_next_r == u_ctl.rec_next_r + seq_t'(u_ctl.count_r));
        f_offer_next : assert (u_ctl.acc_next_r == offer_seq_r);
      end
      if (u_ctl.inner_active_r)
        f_inner_live :
        assert (u_ctl.live[u_ctl.inner_ctx_r] && u_ctl.ctx_r[u_ctl.inner_ctx_r].state == CTX_INNER);
    end
  end

endmodule
