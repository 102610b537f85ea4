module apz_iterctl_formal
  import apz_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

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

    input logic        i_accept,
    input job_t        i_accept_job,
    input logic        i_abort,
    input job_t        i_abort_job,
    input logic [31:0] i_wdog_cycles
);

  localparam int unsigned N_CTX = 4;
  localparam int unsigned CANCEL_W = 11;
  localparam int unsigned CANCEL_ACK = ILV_RD_LAT + 4;

  // sizes copied from the controller
  always_comb f_sizes : assert (N_CTX == u_ctl.N_CTX);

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
  cw_result_t                  cmp;
  logic       [DEC_WORD_W-1:0] dec_rd_data;
  logic                        wdog_stuck;
  logic                        idle;

  apz_iterctl u_ctl (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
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
      .i_cmp_ready     (i_cmp_ready),
      .o_cmp           (cmp),
      .i_dec_rd_valid  (i_dec_rd_valid),
      .i_dec_rd_buf    (i_dec_rd_buf),
      .i_dec_rd_word   (i_dec_rd_word),
      .o_dec_rd_data   (dec_rd_data),
      .i_dec_free_valid(i_dec_free_valid),
      .i_dec_free_buf  (i_dec_free_buf),
      .i_accept        (i_accept),
      .i_accept_job    (i_accept_job),
      .i_abort         (i_abort),
      .i_abort_job     (i_abort_job),
      .i_wdog_cycles   (i_wdog_cycles),
      .o_wdog_stuck    (wdog_stuck),
      .o_idle          (idle)
  );

  // reset in the first cycle
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  logic rdy_stall_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rdy_stall_r <= 1'b0;
    else rdy_stall_r <= i_rdy_valid && !rdy_ready;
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

  // sisos, channel store and dma keep their own handshakes; the decision buffer unit is cut
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (i_rst_n && started_r) begin
      if (rdy_stall_r) assume (i_rdy_valid);
      if (in_start) assume (!i_in_busy);
      if (out_start) assume (!i_out_busy);
      if (i_in_done) assume (u_ctl.inner_active_r);
      if (i_out_done) assume (u_ctl.outer_active_r);
      if (i_dec_free_valid)
        assume (int'(i_dec_free_buf) < N_DECBUF && u_ctl.dec_dma_r[i_dec_free_buf]);
      if (i_dec_rd_valid) assume (int'(i_dec_rd_buf) < N_DECBUF && u_ctl.dec_dma_r[i_dec_rd_buf]);
      if (i_dec_valid) assume (u_ctl.outer_active_r && i_dec_buf == out_dec);
      // a codeword that lost sync gave its buffer back, and another codeword may hold it
      if (i_rdy_valid && !i_rdy_sync_lost)
        assume (int'(i_rdy_buf) < N_CHBUF && !u_ctl.rdy_buf_held);
      if (i_rdy_valid && u_ctl.seq_known_r) assume (i_rdy_desc.seq == u_ctl.acc_next_r);

      // every accepted codeword not yet taken holds a record of the channel store
      if (i_rdy_valid) assume (u_ctl.pend_count_r != '0);
      if (i_accept) assume (int'(u_ctl.pend_count_r) < N_CHREC || (i_rdy_valid && rdy_ready));
    end
  end

  // invariants for the induction step
  logic [1:0] offset[N_CTX];

  always_comb begin
    for (int i = 0; i < N_CTX; i++) offset[i] = 2'(i) - u_ctl.head_r;
  end

  always_comb begin
    if (i_rst_n && started_r) begin
      for (int i = 0; i < N_CTX; i++) begin
        if (u_ctl.live[i]) begin
          assert (int'(u_ctl.ctx_r[i].dec) < N_DECBUF);
          if (!u_ctl.ctx_r[i].sync_lost) assert (int'(u_ctl.ctx_r[i].chbuf) < N_CHBUF);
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
      if (u_ctl.in_cancel_count_r != '0)
        f_in_cancel : assert (u_ctl.in_cancel_r && (u_ctl.inner_stop || in_done_q));
      if (u_ctl.out_cancel_count_r != '0)
        f_out_cancel : assert (u_ctl.out_cancel_r && u_ctl.outer_stop);
      if (!u_ctl.in_late_r) begin
        f_in_count : assert (u_ctl.in_cancel_count_r <= CANCEL_W'(CANCEL_ACK));
        if (u_ctl.inner_stop)
          f_in_age : assert (u_ctl.in_stop_age_r <= u_ctl.in_cancel_count_r + 1'b1);
      end
      if (!u_ctl.out_late_r) begin
        f_out_count : assert (u_ctl.out_cancel_count_r <= CANCEL_W'(CANCEL_ACK));
        if (u_ctl.outer_stop)
          f_out_age : assert (u_ctl.out_stop_age_r <= u_ctl.out_cancel_count_r + 1'b1);
      end
      if (rel_valid) f_rel_range : assert (int'(rel_buf) < N_CHBUF);
      if (u_ctl.count_r != '0) f_seq_known : assert (u_ctl.seq_known_r);
      if (u_ctl.seq_known_r)
        f_seq_next : assert (u_ctl.acc_next_r == u_ctl.rec_next_r + seq_t'(u_ctl.count_r));
      if (u_ctl.inner_active_r)
        f_inner_live :
        assert (u_ctl.live[u_ctl.inner_ctx_r] && u_ctl.ctx_r[u_ctl.inner_ctx_r].state == CTX_INNER);
    end
  end

endmodule
