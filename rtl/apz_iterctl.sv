module apz_iterctl
  import apz_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // ready codewords from the channel store
    input  logic                   i_rdy_valid,
    output logic                   o_rdy_ready,
    input  chbuf_t                 i_rdy_buf,
    input  desc_t                  i_rdy_desc,
    input  logic   [OVF_CNT_W-1:0] i_rdy_ovf_count,
    input  logic                   i_rdy_sync_lost,
    output logic                   o_rel_valid,
    output chbuf_t                 o_rel_buf,

    // ecc events
    input logic     i_ch_ecc_sec,
    input logic     i_ch_ecc_ded,
    input chbuf_t   i_ch_ecc_buf,
    input logic     i_il_ecc_sec,
    input logic     i_il_ecc_ded,
    input slot_id_t i_il_ecc_slot,

    // inner siso
    output logic     o_in_start,
    output slot_id_t o_in_slot,
    output chbuf_t   o_in_buf,
    output desc_t    o_in_desc,
    output logic     o_in_first,
    output logic     o_in_cancel,
    input  logic     i_in_busy,
    input  logic     i_in_done,

    // outer siso
    output logic     o_out_start,
    output slot_id_t o_out_slot,
    output decbuf_t  o_out_dec,
    output desc_t    o_out_desc,
    output logic     o_out_first,
    output logic     o_out_cancel,
    input  logic     i_out_busy,
    input  logic     i_out_done,

    // decisions from the outer siso
    input logic                  i_dec_valid,
    input decbuf_t               i_dec_buf,
    input step_t                 i_dec_step,
    input logic    [N_OUTER-1:0] i_dec_bits,
    input logic    [N_OUTER-1:0] i_dec_use,

    // completions to the output dma
    output logic                        o_cmp_valid,
    input  logic                        i_cmp_ready,
    output cw_result_t                  o_cmp,
    input  logic                        i_dec_rd_valid,
    input  decbuf_t                     i_dec_rd_buf,
    input  logic       [DEC_ADDR_W-1:0] i_dec_rd_word,
    output logic       [DEC_WORD_W-1:0] o_dec_rd_data,
    input  logic                        i_dec_free_valid,
    input  decbuf_t                     i_dec_free_buf,

    // job control
    input  logic        i_accept,
    input  job_t        i_accept_job,
    input  logic        i_abort,
    input  job_t        i_abort_job,
    input  logic [31:0] i_wdog_cycles,
    output logic        o_wdog_stuck,
    output logic        o_idle
);

  // codewords from acceptance to their record, two decoding and the rest waiting
  localparam int unsigned N_CTX = 4;
  localparam int unsigned CTX_W = $clog2(N_CTX);

  // a cancelled pass drains at most two windows of an inner pass at M = 128, two cycles a
  // symbol, plus its pipelines, which is a few hundred cycles, and 1,024 leaves margin
  localparam int unsigned CANCEL_LIMIT = 1024;
  localparam int unsigned CANCEL_W = $clog2(CANCEL_LIMIT + 1);

  typedef logic [CTX_W-1:0] ctx_idx_t;

  ctx_t                 ctx_r     [N_CTX];
  ctx_t                 ctx_nxt   [N_CTX];
  ctx_idx_t             head_r;
  ctx_idx_t             head_nxt;
  logic     [  CTX_W:0] count_r;
  logic     [  CTX_W:0] count_nxt;
  logic     [N_CTX-1:0] live;
  logic     [N_CTX-1:0] held;

  // live codewords, and those holding a slot
  always_comb begin
    for (int i = 0; i < N_CTX; i++) begin
      live[i] = {1'b0, ctx_idx_t'(i - int'(head_r))} < count_r;
      held[i] = live[i] && ctx_r[i].bound && ctx_r[i].state != CTX_DONE;
    end
  end

  // resources held by live codewords
  logic     [  N_SLOT-1:0] slot_busy;
  logic     [N_DECBUF-1:0] dec_bound;
  logic     [N_DECBUF-1:0] dec_dma_r;
  logic     [N_DECBUF-1:0] dec_dma_nxt;
  slot_id_t                free_slot;
  logic                    free_slot_any;
  decbuf_t                 free_dec;
  logic                    free_dec_any;

  always_comb begin
    slot_busy = '0;
    dec_bound = '0;
    for (int i = 0; i < N_CTX; i++) begin
      if (live[i] && ctx_r[i].bound) dec_bound[ctx_r[i].dec] = 1'b1;
      if (held[i]) slot_busy[ctx_r[i].slot] = 1'b1;
    end
    free_slot_any = 1'b0;
    free_slot     = '0;
    for (int s = N_SLOT - 1; s >= 0; s--) begin
      if (!slot_busy[s]) begin
        free_slot_any = 1'b1;
        free_slot     = slot_id_t'(s);
      end
    end
    free_dec_any = 1'b0;
    free_dec     = '0;
    for (int d = N_DECBUF - 1; d >= 0; d--) begin
      if (!dec_bound[d] && !dec_dma_r[d]) begin
        free_dec_any = 1'b1;
        free_dec     = decbuf_t'(d);
      end
    end
  end

  // decode-time watchdog per slot
  logic [N_SLOT-1:0][31:0] wdog_count_r;
  logic [N_SLOT-1:0]       wdog_fire;

  always_comb begin
    for (int s = 0; s < N_SLOT; s++) begin
      wdog_fire[s] = slot_busy[s] && (i_wdog_cycles != '0) && (wdog_count_r[s] >= i_wdog_cycles);
    end
  end

  // errors, aborts and watchdog
  logic [N_CTX-1:0] sec_now;
  logic [N_CTX-1:0] ded_now;
  logic [N_CTX-1:0] abort_match;
  logic [N_CTX-1:0] abort_now;
  logic [N_CTX-1:0] abort_late;
  logic [N_CTX-1:0] wdog_expired;
  logic [N_CTX-1:0] wdog_now;
  logic [N_CTX-1:0] wdog_late;
  logic [N_CTX-1:0] stopping;
  logic [N_CTX-1:0] pass_ended;

  always_comb begin
    for (int i = 0; i < N_CTX; i++) begin
      logic slot_events;
      logic chbuf_events;
      // the first inner pass reads whatever the slot holds and ignores it
      slot_events = held[i] && (i_il_ecc_slot == ctx_r[i].slot) &&
          !(ctx_r[i].state == CTX_INNER && ctx_r[i].iters == '0);
      chbuf_events = held[i] && (i_ch_ecc_buf == ctx_r[i].chbuf);
      sec_now[i] = (i_ch_ecc_sec && chbuf_events) || (i_il_ecc_sec && slot_events);
      ded_now[i] = (i_ch_ecc_ded && chbuf_events) || (i_il_ecc_ded && slot_events);
      abort_match[i] = held[i] && i_abort && (ctx_r[i].desc.job == i_abort_job);
      wdog_expired[i] = held[i] && wdog_fire[ctx_r[i].slot];
    end
  end

  chbuf_t in_buf_r;
  desc_t in_desc_r;
  logic in_first_r;
  slot_id_t in_slot_r;
  logic in_start_r;
  decbuf_t out_dec_r;
  desc_t out_desc_r;
  logic out_first_r;
  slot_id_t out_slot_r;
  logic out_start_r;

  // decision buffers and crc
  logic    dec_idle;
  logic    crc_valid;
  logic    crc_ok;
  decbuf_t crc_buf;

  apz_decbuf u_decbuf (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_dec_valid (i_dec_valid),
      .i_dec_buf   (i_dec_buf),
      .i_dec_step  (i_dec_step),
      .i_dec_bits  (i_dec_bits),
      .i_dec_use   (i_dec_use),
      .i_rate      (out_desc_r.rate),
      .i_pass_start(out_start_r),
      .o_crc_valid (crc_valid),
      .o_crc_ok    (crc_ok),
      .o_crc_buf   (crc_buf),
      .o_idle      (dec_idle),
      .i_rd_valid  (i_dec_rd_valid),
      .i_rd_buf    (i_dec_rd_buf),
      .i_rd_word   (i_dec_rd_word),
      .o_rd_data   (o_dec_rd_data)
  );

  // pass bookkeeping
  logic     inner_active_r;
  ctx_idx_t inner_ctx_r;
  logic     outer_active_r;
  ctx_idx_t outer_ctx_r;
  logic     out_cancel_sent_r;
  logic     out_cancelled;
  logic     inner_stop;
  logic     outer_stop;
  logic     crc_seen_r;
  logic     crc_pass_r;
  logic     crc_seen_nxt;
  logic     crc_pass_nxt;
  logic     crc_hit;
  logic     start_inner;
  ctx_idx_t start_inner_ctx;
  logic     start_outer;
  ctx_idx_t start_outer_ctx;
  logic     take;
  logic     take_direct;
  logic     binding;
  logic     rdy_abort;
  logic     rel_any;
  ctx_idx_t rel_ctx;
  logic     pop;
  logic     head_hands_over;
  decbuf_t  head_dec;

  // an abort or watchdog expiry from the done of an outer pass on waits for the pass's check, so
  // that a pass that ends the decode keeps its result
  assign out_cancelled = out_cancel_sent_r || o_out_cancel;

  always_comb begin
    for (int i = 0; i < N_CTX; i++) begin
      pass_ended[i] = live[i] && (ctx_r[i].state == CTX_CHECK ||
          (ctx_r[i].state == CTX_OUTER && outer_active_r && i_out_done &&
           (outer_ctx_r == ctx_idx_t'(i)) && !out_cancelled));
    end
  end

  assign abort_now  = abort_match & ~pass_ended;
  assign abort_late = abort_match & pass_ended;
  assign wdog_now   = wdog_expired & ~pass_ended;
  assign wdog_late  = wdog_expired & pass_ended;

  always_comb begin
    for (int i = 0; i < N_CTX; i++) begin
      stopping[i] = ctx_r[i].stop || ded_now[i] || abort_now[i] || wdog_now[i];
    end
  end

  // accepted codewords not yet taken, oldest first
  // an abort marks these by job id, because they are still in the front end or the channel
  // store where the contexts cannot see them, and every one holds a record there
  localparam int unsigned N_PEND = N_CHREC;
  localparam int unsigned PEND_W = $clog2(N_PEND + 1);

  job_t              pend_job_r     [N_PEND];
  job_t              pend_job_nxt   [N_PEND];
  logic [N_PEND-1:0] pend_abort_r;
  logic [N_PEND-1:0] pend_abort_nxt;
  logic [PEND_W-1:0] pend_count_r;
  logic [PEND_W-1:0] pend_count_nxt;

  always_comb begin
    logic [N_PEND-1:0] marked;
    logic [PEND_W-1:0] tail;

    // abort marks
    for (int i = 0; i < N_PEND; i++) begin
      marked[i] = pend_abort_r[i] ||
          (i_abort && (PEND_W'(i) < pend_count_r) && (pend_job_r[i] == i_abort_job));
    end

    // take from the head
    for (int i = 0; i < N_PEND; i++) begin
      pend_job_nxt[i]   = pend_job_r[i];
      pend_abort_nxt[i] = marked[i];
    end
    pend_count_nxt = pend_count_r;
    if (take) begin
      for (int i = 0; i < N_PEND - 1; i++) begin
        pend_job_nxt[i]   = pend_job_r[i+1];
        pend_abort_nxt[i] = marked[i+1];
      end
      pend_job_nxt[N_PEND-1]   = '0;
      pend_abort_nxt[N_PEND-1] = 1'b0;
      pend_count_nxt           = pend_count_r - 1'b1;
    end

    // a codeword accepted in the cycle of an abort came after it
    tail = pend_count_nxt;
    if (i_accept) begin
      for (int i = 0; i < N_PEND; i++) begin
        if (PEND_W'(i) == tail) begin
          pend_job_nxt[i]   = i_accept_job;
          pend_abort_nxt[i] = 1'b0;
        end
      end
      pend_count_nxt = pend_count_nxt + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < N_PEND; i++) pend_job_r[i] <= '0;
      pend_abort_r <= '0;
      pend_count_r <= '0;
    end else begin
      for (int i = 0; i < N_PEND; i++) pend_job_r[i] <= pend_job_nxt[i];
      pend_abort_r <= pend_abort_nxt;
      pend_count_r <= pend_count_nxt;
    end
  end

  // codewords of an aborted job or without sync skip the decode
  assign rdy_abort = pend_abort_r[0] || (i_abort && (i_rdy_desc.job == i_abort_job));
  assign take_direct = i_rdy_sync_lost || rdy_abort;
  assign o_rdy_ready = (count_r < (CTX_W + 1)'(N_CTX)) &&
      (take_direct || (free_slot_any && free_dec_any));
  assign take = i_rdy_valid && o_rdy_ready;
  assign binding = take && !take_direct;

  assign crc_hit = crc_valid && live[outer_ctx_r] && ctx_r[outer_ctx_r].bound &&
      (ctx_r[outer_ctx_r].state == CTX_OUTER || ctx_r[outer_ctx_r].state == CTX_CHECK) &&
      (crc_buf == ctx_r[outer_ctx_r].dec);

  // record of the oldest codeword
  assign o_cmp_valid = (count_r != '0) && (ctx_r[head_r].state == CTX_DONE) && !ctx_r[head_r].rel_pend;
  assign pop = o_cmp_valid && i_cmp_ready;
  assign head_hands_over = ctx_r[head_r].bound && ctx_r[head_r].has_data;
  assign head_dec = ctx_r[head_r].dec;

  always_comb begin
    o_cmp.desc = ctx_r[head_r].desc;
    o_cmp.iters = ctx_r[head_r].iters;
    o_cmp.crc_ok = ctx_r[head_r].crc_ok;
    o_cmp.good      = ctx_r[head_r].crc_ok && (ctx_r[head_r].ovf == '0) && !ctx_r[head_r].ded &&
        !ctx_r[head_r].stop && !ctx_r[head_r].sync_lost;
    o_cmp.ovf_count = ctx_r[head_r].ovf;
    o_cmp.ecc_sec = ctx_r[head_r].sec;
    o_cmp.ecc_ded = ctx_r[head_r].ded;
    o_cmp.watchdog = ctx_r[head_r].wdog;
    o_cmp.aborted = ctx_r[head_r].aborted;
    o_cmp.sync_lost = ctx_r[head_r].sync_lost;
    o_cmp.has_data = ctx_r[head_r].has_data;
    o_cmp.decbuf = ctx_r[head_r].dec;
  end

  // oldest waiting codeword per siso
  always_comb begin
    start_inner     = 1'b0;
    start_inner_ctx = '0;
    start_outer     = 1'b0;
    start_outer_ctx = '0;
    for (int k = N_CTX - 1; k >= 0; k--) begin
      ctx_idx_t i;
      i = head_r + ctx_idx_t'(k);
      if (live[i] && ctx_r[i].state == CTX_WAIT_INNER && !stopping[i]) begin
        start_inner     = 1'b1;
        start_inner_ctx = i;
      end
      if (live[i] && ctx_r[i].state == CTX_WAIT_OUTER && !stopping[i]) begin
        start_outer     = 1'b1;
        start_outer_ctx = i;
      end
    end
    if (inner_active_r || i_in_busy || in_start_r) start_inner = 1'b0;
    if (outer_active_r || i_out_busy || out_start_r || !dec_idle) start_outer = 1'b0;
  end

  // chbuf releases, one a cycle
  always_comb begin
    rel_any = 1'b0;
    rel_ctx = '0;
    for (int i = N_CTX - 1; i >= 0; i--) begin
      if (live[i] && ctx_r[i].rel_pend) begin
        rel_any = 1'b1;
        rel_ctx = ctx_idx_t'(i);
      end
    end
  end

  // aborts and expiries that wait for the check of a completed outer pass
  logic [N_CTX-1:0] abort_pend_r;
  logic [N_CTX-1:0] abort_pend_nxt;
  logic [N_CTX-1:0] wdog_pend_r;
  logic [N_CTX-1:0] wdog_pend_nxt;

  // decode ends at this check
  logic [N_CTX-1:0] last_pass;

  always_comb begin
    for (int i = 0; i < N_CTX; i++) begin
      last_pass[i] = (ctx_r[i].desc.early_stop && crc_pass_r) ||
          (ctx_r[i].iters + 1'b1 >= ctx_r[i].desc.iter_limit);
    end
  end

  // codeword state
  always_comb begin
    iter_t    iters;
    ctx_idx_t tail;
    iters = '0;
    tail  = head_r + ctx_idx_t'(count_r);
    for (int i = 0; i < N_CTX; i++) ctx_nxt[i] = ctx_r[i];
    head_nxt     = head_r;
    count_nxt    = count_r;
    dec_dma_nxt  = dec_dma_r;
    crc_seen_nxt = crc_seen_r;
    crc_pass_nxt = crc_pass_r;

    // held aborts and expiries, cleared for a new codeword
    if (take) begin
      abort_pend_nxt = abort_pend_r & ~(N_CTX'(1) << tail);
      wdog_pend_nxt  = wdog_pend_r & ~(N_CTX'(1) << tail);
    end else begin
      abort_pend_nxt = abort_pend_r;
      wdog_pend_nxt  = wdog_pend_r;
    end

    // errors, aborts and the watchdog
    for (int i = 0; i < N_CTX; i++) begin
      if (sec_now[i]) ctx_nxt[i].sec = 1'b1;
      if (ded_now[i]) ctx_nxt[i].ded = 1'b1;
      if (abort_now[i]) ctx_nxt[i].aborted = 1'b1;
      if (abort_late[i]) abort_pend_nxt[i] = 1'b1;
      if (wdog_now[i]) ctx_nxt[i].wdog = 1'b1;
      if (wdog_late[i]) wdog_pend_nxt[i] = 1'b1;
      if (stopping[i]) ctx_nxt[i].stop = 1'b1;
    end

    // crc of the outer pass
    if (crc_hit) begin
      crc_seen_nxt = 1'b1;
      crc_pass_nxt = crc_ok;
    end

    // pass ends
    // a pass is cancelled only if the siso was told so, and a later stop acts after it
    if (inner_active_r && i_in_done) begin
      if (ctx_nxt[inner_ctx_r].stop) begin
        ctx_nxt[inner_ctx_r].state    = CTX_DONE;
        ctx_nxt[inner_ctx_r].rel_pend = 1'b1;
      end else begin
        ctx_nxt[inner_ctx_r].state = CTX_WAIT_OUTER;
      end
    end
    if (outer_active_r && i_out_done) begin
      if (out_cancelled) begin
        // decisions of a cancelled outer pass are partly overwritten
        ctx_nxt[outer_ctx_r].has_data = 1'b0;
        ctx_nxt[outer_ctx_r].state    = CTX_DONE;
        ctx_nxt[outer_ctx_r].rel_pend = 1'b1;
      end else begin
        ctx_nxt[outer_ctx_r].state = CTX_CHECK;
      end
    end

    // stop rules
    for (int i = 0; i < N_CTX; i++) begin
      if (live[i] && ctx_r[i].state == CTX_CHECK && crc_seen_r) begin
        iters               = ctx_r[i].iters + 1'b1;
        ctx_nxt[i].iters    = iters;
        ctx_nxt[i].crc_ok   = crc_pass_r;
        ctx_nxt[i].has_data = 1'b1;
        if (ctx_nxt[i].stop || last_pass[i]) begin
          ctx_nxt[i].state    = CTX_DONE;
          ctx_nxt[i].rel_pend = 1'b1;
        end else if (abort_pend_nxt[i] || wdog_pend_nxt[i]) begin
          ctx_nxt[i].aborted  = abort_pend_nxt[i];
          ctx_nxt[i].wdog     = wdog_pend_nxt[i];
          ctx_nxt[i].stop     = 1'b1;
          ctx_nxt[i].state    = CTX_DONE;
          ctx_nxt[i].rel_pend = 1'b1;
        end else begin
          ctx_nxt[i].state = CTX_WAIT_INNER;
        end
      end
    end

    // stops between passes
    for (int i = 0; i < N_CTX; i++) begin
      if (live[i] && ctx_nxt[i].stop && (ctx_r[i].state == CTX_WAIT_INNER ||
                                         ctx_r[i].state == CTX_WAIT_OUTER)) begin
        ctx_nxt[i].state    = CTX_DONE;
        ctx_nxt[i].rel_pend = 1'b1;
      end
    end

    // pass starts
    if (start_inner) ctx_nxt[start_inner_ctx].state = CTX_INNER;
    if (start_outer) begin
      ctx_nxt[start_outer_ctx].state = CTX_OUTER;
      crc_seen_nxt = 1'b0;
    end

    if (rel_any) ctx_nxt[rel_ctx].rel_pend = 1'b0;

    // record hand-over, a buffer without decisions comes straight back
    if (pop) begin
      if (head_hands_over) dec_dma_nxt[head_dec] = 1'b1;
      head_nxt  = head_r + 1'b1;
      count_nxt = count_nxt - 1'b1;
    end
    if (i_dec_free_valid) dec_dma_nxt[i_dec_free_buf] = 1'b0;

    // acceptance
    if (take) begin
      ctx_nxt[tail]       = '0;
      ctx_nxt[tail].desc  = i_rdy_desc;
      ctx_nxt[tail].chbuf = i_rdy_buf;
      ctx_nxt[tail].ovf   = i_rdy_ovf_count;
      ctx_nxt[tail].slot  = free_slot;
      ctx_nxt[tail].dec   = free_dec;
      if (take_direct) begin
        // a codeword that lost sync has already given its buffer back to the channel store
        ctx_nxt[tail].sync_lost = i_rdy_sync_lost;
        ctx_nxt[tail].aborted   = rdy_abort;
        ctx_nxt[tail].stop      = rdy_abort;
        ctx_nxt[tail].state     = CTX_DONE;
        ctx_nxt[tail].rel_pend  = !i_rdy_sync_lost;
      end else begin
        ctx_nxt[tail].bound = 1'b1;
        ctx_nxt[tail].state = CTX_WAIT_INNER;
      end
      count_nxt = count_nxt + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < N_CTX; i++) ctx_r[i] <= '0;
      head_r     <= '0;
      count_r    <= '0;
      dec_dma_r  <= '0;
      crc_seen_r <= 1'b0;
      crc_pass_r <= 1'b0;
    end else begin
      for (int i = 0; i < N_CTX; i++) ctx_r[i] <= ctx_nxt[i];
      head_r     <= head_nxt;
      count_r    <= count_nxt;
      dec_dma_r  <= dec_dma_nxt;
      crc_seen_r <= crc_seen_nxt;
      crc_pass_r <= crc_pass_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_pend_r <= '0;
      wdog_pend_r  <= '0;
    end else begin
      abort_pend_r <= abort_pend_nxt;
      wdog_pend_r  <= wdog_pend_nxt;
    end
  end

  // siso pass control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inner_active_r    <= 1'b0;
      inner_ctx_r       <= '0;
      outer_active_r    <= 1'b0;
      outer_ctx_r       <= '0;
      in_start_r        <= 1'b0;
      out_start_r       <= 1'b0;
      out_cancel_sent_r <= 1'b0;
      in_slot_r         <= '0;
      in_buf_r          <= '0;
      in_desc_r         <= '0;
      in_first_r        <= 1'b0;
      out_slot_r        <= '0;
      out_dec_r         <= '0;
      out_desc_r        <= '0;
      out_first_r       <= 1'b0;
    end else begin
      in_start_r  <= start_inner;
      out_start_r <= start_outer;
      if (start_outer) out_cancel_sent_r <= 1'b0;
      else if (o_out_cancel) out_cancel_sent_r <= 1'b1;
      if (start_inner) begin
        inner_active_r <= 1'b1;
        inner_ctx_r    <= start_inner_ctx;
        in_slot_r      <= ctx_r[start_inner_ctx].slot;
        in_buf_r       <= ctx_r[start_inner_ctx].chbuf;
        in_desc_r      <= ctx_r[start_inner_ctx].desc;
        in_first_r     <= ctx_r[start_inner_ctx].iters == '0;
      end else if (i_in_done) begin
        inner_active_r <= 1'b0;
      end
      if (start_outer) begin
        outer_active_r <= 1'b1;
        outer_ctx_r    <= start_outer_ctx;
        out_slot_r     <= ctx_r[start_outer_ctx].slot;
        out_dec_r      <= ctx_r[start_outer_ctx].dec;
        out_desc_r     <= ctx_r[start_outer_ctx].desc;
        out_first_r    <= ctx_r[start_outer_ctx].iters == '0;
      end else if (i_out_done) begin
        outer_active_r <= 1'b0;
      end
    end
  end

  assign o_in_buf = in_buf_r;
  assign o_in_desc = in_desc_r;
  assign o_in_first = in_first_r;
  assign o_in_slot = in_slot_r;
  assign o_in_start = in_start_r;
  assign o_out_dec = out_dec_r;
  assign o_out_desc = out_desc_r;
  assign o_out_first = out_first_r;
  assign o_out_slot = out_slot_r;
  assign o_out_start = out_start_r;

  assign inner_stop = inner_active_r && ctx_r[inner_ctx_r].stop;
  assign outer_stop = outer_active_r && ctx_r[outer_ctx_r].stop;
  assign o_in_cancel = inner_stop && i_in_busy;
  assign o_out_cancel = outer_stop && i_out_busy;

  chbuf_t rel_buf_r;
  logic   rel_valid_r;

  // channel buffer releases
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_valid_r <= 1'b0;
      rel_buf_r   <= '0;
    end else begin
      rel_valid_r <= rel_any;
      if (rel_any) rel_buf_r <= ctx_r[rel_ctx].chbuf;
    end
  end

  assign o_rel_buf   = rel_buf_r;
  assign o_rel_valid = rel_valid_r;

  // watchdog counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wdog_count_r <= '0;
    end else begin
      for (int s = 0; s < N_SLOT; s++) begin
        if (binding && free_slot == slot_id_t'(s)) wdog_count_r[s] <= '0;
        else if (slot_busy[s] && wdog_count_r[s] != '1) wdog_count_r[s] <= wdog_count_r[s] + 1'b1;
      end
    end
  end

  // a cancel that is never acknowledged needs a soft reset
  logic [CANCEL_W-1:0] in_cancel_count_r;
  logic [CANCEL_W-1:0] out_cancel_count_r;

  logic wdog_stuck_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_cancel_count_r  <= '0;
      out_cancel_count_r <= '0;
      wdog_stuck_r       <= 1'b0;
    end else begin
      if (!o_in_cancel) in_cancel_count_r <= '0;
      else if (in_cancel_count_r != CANCEL_W'(CANCEL_LIMIT))
        in_cancel_count_r <= in_cancel_count_r + 1'b1;
      if (!o_out_cancel) out_cancel_count_r <= '0;
      else if (out_cancel_count_r != CANCEL_W'(CANCEL_LIMIT))
        out_cancel_count_r <= out_cancel_count_r + 1'b1;
      if (in_cancel_count_r == CANCEL_W'(CANCEL_LIMIT) || out_cancel_count_r == CANCEL_W'(CANCEL_LIMIT))
        wdog_stuck_r <= 1'b1;
    end
  end

  assign o_wdog_stuck = wdog_stuck_r;

  assign o_idle = (count_r == '0) && !inner_active_r && !outer_active_r && dec_idle;

`ifndef SYNTHESIS
  logic       [  N_SLOT-1:0] slot_dup;
  logic       [N_DECBUF-1:0] dec_dup;
  logic                      cmp_stall_r;
  logic                      rdy_stall_r;
  logic                      dec_free_r;
  decbuf_t                   dec_free_buf_r;
  cw_result_t                cmp_prev_r;
  logic                      outer_owns;
  logic                      inner_owns;
  logic                      seq_known_r;
  seq_t                      acc_next_r;
  seq_t                      rec_next_r;
  logic                      in_cancel_r;
  logic                      out_cancel_r;
  logic       [CANCEL_W-1:0] in_stop_age_r;
  logic       [CANCEL_W-1:0] out_stop_age_r;
  logic                      in_late_r;
  logic                      out_late_r;
  logic       [ N_CHBUF-1:0] chbuf_held;
  logic       [ N_CHBUF-1:0] chbuf_dup;
  logic                      rdy_buf_held;
  logic       [   N_CTX-1:0] lost_release;
  logic                      pend_clear;
  logic                      check_wdog;
  logic                      check_abort;
  logic                      flag_unstopped;

  // a siso ends a cancelled pass within ILV_RD_LAT + 4 cycles, after its reads in flight
  localparam int unsigned CANCEL_ACK = ILV_RD_LAT + 4;

  // array elements are read here, because yosys cannot read them inside an assertion
  assign outer_owns = ctx_r[outer_ctx_r].bound && ctx_r[outer_ctx_r].state == CTX_OUTER &&
      ctx_r[outer_ctx_r].dec == out_dec_r && ctx_r[outer_ctx_r].slot == out_slot_r;
  assign inner_owns = ctx_r[inner_ctx_r].bound && ctx_r[inner_ctx_r].state == CTX_INNER &&
      ctx_r[inner_ctx_r].slot == in_slot_r && ctx_r[inner_ctx_r].chbuf == in_buf_r;

  always_comb begin
    slot_dup = '0;
    dec_dup  = '0;
    for (int i = 0; i < N_CTX; i++) begin
      if (live[i] && ctx_r[i].bound && dec_dma_r[ctx_r[i].dec]) dec_dup[ctx_r[i].dec] = 1'b1;
      for (int k = i + 1; k < N_CTX; k++) begin
        if (live[i] && live[k] && ctx_r[i].bound && ctx_r[k].bound &&
            ctx_r[i].state != CTX_DONE && ctx_r[k].state != CTX_DONE &&
            ctx_r[i].slot == ctx_r[k].slot)
          slot_dup[ctx_r[i].slot] = 1'b1;
        if (live[i] && live[k] && ctx_r[i].bound && ctx_r[k].bound && ctx_r[i].dec == ctx_r[k].dec)
          dec_dup[ctx_r[i].dec] = 1'b1;
      end
    end
  end

  // channel buffers held
  always_comb begin
    chbuf_held = '0;
    chbuf_dup  = '0;
    for (int i = 0; i < N_CTX; i++) begin
      if (live[i] && (ctx_r[i].state != CTX_DONE || ctx_r[i].rel_pend)) begin
        if (chbuf_held[ctx_r[i].chbuf]) chbuf_dup[ctx_r[i].chbuf] = 1'b1;
        chbuf_held[ctx_r[i].chbuf] = 1'b1;
      end
    end
    if (rel_valid_r) begin
      if (chbuf_held[rel_buf_r]) chbuf_dup[rel_buf_r] = 1'b1;
      chbuf_held[rel_buf_r] = 1'b1;
    end
    rdy_buf_held = chbuf_held[i_rdy_buf];
    for (int i = 0; i < N_CTX; i++) begin
      lost_release[i] = live[i] && ctx_r[i].sync_lost && (ctx_r[i].rel_pend || ctx_r[i].bound);
    end
  end

  // entries past the pending count
  always_comb begin
    pend_clear = 1'b1;
    for (int i = 0; i < N_PEND; i++) begin
      if (PEND_W'(i) >= pend_count_r && (pend_job_r[i] != '0 || pend_abort_r[i])) pend_clear = 1'b0;
    end
  end

  // stop flags gained while a completed pass is checked
  always_comb begin
    check_wdog     = 1'b0;
    check_abort    = 1'b0;
    flag_unstopped = 1'b0;
    for (int i = 0; i < N_CTX; i++) begin
      if ((ctx_r[i].aborted || ctx_r[i].wdog) && !ctx_r[i].stop) flag_unstopped = 1'b1;
      if (live[i] && ctx_r[i].state == CTX_CHECK) begin
        if (!ctx_r[i].wdog && ctx_nxt[i].wdog && (!crc_seen_r || last_pass[i])) check_wdog = 1'b1;
        if (!ctx_r[i].aborted && ctx_nxt[i].aborted && crc_seen_r && last_pass[i])
          check_abort = 1'b1;
      end
    end
  end

  // previous-cycle flags, reset so that a one-cycle reset leaves no stale antecedent
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmp_stall_r <= 1'b0;
      rdy_stall_r <= 1'b0;
      dec_free_r  <= 1'b0;
    end else begin
      cmp_stall_r <= o_cmp_valid && !i_cmp_ready;
      rdy_stall_r <= i_rdy_valid && !o_rdy_ready;
      dec_free_r  <= i_dec_free_valid;
    end
    cmp_prev_r     <= o_cmp;
    dec_free_buf_r <= i_dec_free_buf;
  end

  // expected sequence numbers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) seq_known_r <= 1'b0;
    else if (take) seq_known_r <= 1'b1;
    if (take) acc_next_r <= i_rdy_desc.seq + 1'b1;
    if (pop) rec_next_r <= rec_next_r + 1'b1;
    else if (take && !seq_known_r) rec_next_r <= i_rdy_desc.seq;
  end

  // stop age and late cancels
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_cancel_r    <= 1'b0;
      out_cancel_r   <= 1'b0;
      in_stop_age_r  <= '0;
      out_stop_age_r <= '0;
      in_late_r      <= 1'b0;
      out_late_r     <= 1'b0;
    end else begin
      in_cancel_r  <= o_in_cancel;
      out_cancel_r <= o_out_cancel;
      if (!inner_stop) in_stop_age_r <= '0;
      else if (in_stop_age_r != '1) in_stop_age_r <= in_stop_age_r + 1'b1;
      if (!outer_stop) out_stop_age_r <= '0;
      else if (out_stop_age_r != '1) out_stop_age_r <= out_stop_age_r + 1'b1;
      if (start_inner) in_late_r <= 1'b0;
      else if (in_cancel_count_r >= CANCEL_W'(CANCEL_ACK)) in_late_r <= 1'b1;
      if (start_outer) out_late_r <= 1'b0;
      else if (out_cancel_count_r >= CANCEL_W'(CANCEL_ACK)) out_late_r <= 1'b1;
    end
  end

  a_ctx_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= (CTX_W + 1)'(N_CTX))
  else $error("apz_iterctl: codeword count out of range");

  a_slot_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_dup == '0)
  else $error("apz_iterctl: two codewords on one slot");

  // decision buffer ownership
  a_dec_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_dup == '0)
  else $error("apz_iterctl: decision buffer with two owners");

  a_dec_handover :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(pop && head_hands_over) || !dec_dma_r[head_dec])
  else $error("apz_iterctl: decision buffer handed to the dma twice");

  a_dec_returned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !dec_free_r || !dec_dma_r[dec_free_buf_r])
  else $error("apz_iterctl: decision buffer returned by the dma but still held");

  a_dec_take_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !binding || (!dec_bound[free_dec] && !dec_dma_r[free_dec]))
  else $error("apz_iterctl: decision buffer bound while owned");

  a_dec_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !outer_active_r ||
      (live[outer_ctx_r] && outer_owns))
  else $error("apz_iterctl: outer pass writes a decision buffer its codeword does not hold");

  a_cmp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !cmp_stall_r || (o_cmp_valid && (o_cmp == cmp_prev_r)))
  else $error("apz_iterctl: record changed before it was taken");

  a_rdy_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !rdy_stall_r || i_rdy_valid)
  else $error("apz_iterctl: ready codeword withdrawn");

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !in_start_r || !i_in_busy)
  else $error("apz_iterctl: inner start while busy");

  a_start_idle_outer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !out_start_r || !i_out_busy)
  else $error("apz_iterctl: outer start while busy");

  // kept as two properties, because verilator ignores disable iff when both operands of a
  // property and fail in one cycle
  a_in_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_in_done || inner_active_r)
  else $error("apz_iterctl: inner siso done without a pass");

  a_out_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_out_done || outer_active_r)
  else $error("apz_iterctl: outer siso done without a pass");

  a_free_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_dec_free_valid || dec_dma_r[i_dec_free_buf])
  else $error("apz_iterctl: decision buffer returned that the dma does not hold");

  a_read_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_dec_rd_valid || dec_dma_r[i_dec_rd_buf])
  else $error("apz_iterctl: dma reads a decision buffer it does not hold");

  a_decisions_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_dec_valid || (outer_active_r && (i_dec_buf == out_dec_r)))
  else $error("apz_iterctl: decisions outside the outer pass");

  // record order
  a_take_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(take && seq_known_r) || (i_rdy_desc.seq == acc_next_r))
  else $error("apz_iterctl: codeword offered out of sequence order");

  a_cmp_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !pop || (seq_known_r && (o_cmp.desc.seq == rec_next_r)))
  else $error("apz_iterctl: record out of acceptance order");

  // channel buffers
  a_chbuf_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chbuf_dup == '0)
  else $error("apz_iterctl: channel buffer held by two codewords");

  a_chbuf_offer_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_rdy_valid || i_rdy_sync_lost || ((i_rdy_buf < chbuf_t'(N_CHBUF)) && !rdy_buf_held))
  else $error("apz_iterctl: channel buffer offered while still held");

  a_lost_no_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lost_release == '0)
  else $error("apz_iterctl: release of a channel buffer for a codeword that lost sync");

  // extrinsic slots
  a_slot_inner_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !inner_active_r ||
      (live[inner_ctx_r] && inner_owns))
  else $error("apz_iterctl: inner pass on a slot or channel buffer its codeword does not hold");

  a_slot_passes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(inner_active_r && outer_active_r) || (in_slot_r != out_slot_r))
  else $error("apz_iterctl: both sisos on one slot");

  a_slot_take_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !binding ||
      (!slot_busy[free_slot] && !(inner_active_r && (in_slot_r == free_slot)) &&
       !(outer_active_r && (out_slot_r == free_slot))))
  else $error("apz_iterctl: slot bound while a codeword or a pass holds it");

  // cancel bounds
  a_in_cancel_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !in_cancel_r || o_in_cancel || !i_in_busy)
  else $error("apz_iterctl: inner cancel dropped while the siso is busy");

  a_out_cancel_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !out_cancel_r || o_out_cancel || !i_out_busy)
  else $error("apz_iterctl: outer cancel dropped while the siso is busy");

  a_in_stop_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_late_r || (in_stop_age_r <= CANCEL_W'(CANCEL_ACK + 1)))
  else $error("apz_iterctl: stopped inner pass not ended within the cancel bound");

  a_out_stop_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_late_r || (out_stop_age_r <= CANCEL_W'(CANCEL_ACK + 1)))
  else $error("apz_iterctl: stopped outer pass not ended within the cancel bound");

  // pending acceptances
  a_pend_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_accept && !take) || (pend_count_r < PEND_W'(N_PEND)))
  else
    $error("apz_iterctl: codeword accepted while every channel store record holds a pending one");

  a_pend_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_rdy_valid || (pend_count_r != '0))
  else $error("apz_iterctl: codeword offered that was never accepted");

  a_pend_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pend_clear)
  else $error("apz_iterctl: stale entry past the pending count");

  // a stop request after the done of an outer pass leaves a pass that ends the decode alone
  a_check_no_wdog :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !check_wdog)
  else
    $error(
        "apz_iterctl: watchdog flag set while a pass is checked, other than to stop a decode it does not end"
    );

  a_check_no_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !check_abort)
  else $error("apz_iterctl: abort flag set on a codeword whose last pass ended its decode");

  // a flagged codeword is stopped, so it is never reported good
  a_flags_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !flag_unstopped)
  else $error("apz_iterctl: abort or watchdog flag without a stop");

  a_free_slot_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(in_start_r && out_start_r) || (in_slot_r != out_slot_r))
  else $error("apz_iterctl: both sisos started on one slot");
`endif

  if (!PARAMS_OK) begin : g_params
    $error("apz_iterctl: illegal build parameters");
  end

endmodule
