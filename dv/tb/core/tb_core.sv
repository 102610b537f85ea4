module tb_core;

  import apz_pkg::*;
  import apz_model_pkg::*;

  localparam int MAX_CW = 24;
  localparam int MAX_REPORT = 24;
  localparam int WDOG_LIMIT = 262144;
  localparam int PROGRESS_LIMIT = 400000;
  localparam int TARGET_CYCLES = 12000;
  localparam int IDLE_WAIT = 300;

  // sequence numbers wrap during the run
  localparam seq_t SEQ_BASE = 16'hfffc;

  localparam int BUF_FREE = 0;
  localparam int BUF_FILLING = 1;
  localparam int BUF_READY = 2;
  localparam int BUF_HELD = 3;

  localparam int DMA_IDLE = 0;
  localparam int DMA_READ = 1;
  localparam int DMA_FREE = 2;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic                             rst_n;
  int                               cycle;

  // nets between the units
  logic                             rdy_valid;
  logic                             rdy_ready;
  chbuf_t                           rdy_buf;
  desc_t                            rdy_desc;
  logic       [ OVF_CNT_W-1:0]      rdy_ovf_count;
  logic                             rdy_sync_lost;
  logic                             rel_valid;
  chbuf_t                           rel_buf;
  logic                             il_ecc_sec;
  logic                             il_ecc_ded;
  slot_id_t                         il_ecc_slot;
  logic                             in_start;
  slot_id_t                         in_slot;
  chbuf_t                           in_buf;
  desc_t                            in_desc;
  logic                             in_first;
  logic                             in_cancel;
  logic                             in_busy;
  logic                             in_done;
  logic                             out_start;
  slot_id_t                         out_slot;
  decbuf_t                          out_dec;
  desc_t                            out_desc;
  logic                             out_first;
  logic                             out_cancel;
  logic                             out_busy;
  logic                             out_done;
  logic                             ch_rd_valid;
  chbuf_t                           ch_rd_buf;
  row_t                             ch_rd_row;
  sym_t       [  ROW_SYMS-1:0]      ch_rd_sym;
  logic                             in_rd_valid;
  slot_id_t                         in_rd_slot;
  mode_e                            in_rd_mode;
  sym_idx_t   [  MAX_SEGS-1:0]      in_rd_sym;
  llr_t       [  IL_LANES-1:0]      in_rd_llr;
  logic                             in_wr_valid;
  slot_id_t                         in_wr_slot;
  mode_e                            in_wr_mode;
  sym_idx_t   [  MAX_SEGS-1:0]      in_wr_sym;
  logic       [  IL_LANES-1:0]      in_wr_mask;
  llr_t       [  IL_LANES-1:0]      in_wr_llr;
  logic                             ol_rd_valid;
  slot_id_t                         ol_rd_slot;
  rate_e                            ol_rd_rate;
  step_t                            ol_rd_step;
  llr_t       [   N_OUTER-1:0][1:0] ol_rd_llr;
  pos_t       [   N_OUTER-1:0][1:0] ol_rd_pos;
  logic       [   N_OUTER-1:0][1:0] ol_rd_use;
  logic                             ol_wr_valid;
  slot_id_t                         ol_wr_slot;
  pos_t       [   N_OUTER-1:0][1:0] ol_wr_pos;
  logic       [   N_OUTER-1:0][1:0] ol_wr_mask;
  llr_t       [   N_OUTER-1:0][1:0] ol_wr_llr;
  logic                             dec_valid;
  decbuf_t                          dec_buf;
  step_t                            dec_step;
  logic       [   N_OUTER-1:0]      dec_bits;
  logic       [   N_OUTER-1:0]      dec_use;
  logic                             cmp_valid;
  logic                             cmp_ready;
  cw_result_t                       cmp;
  logic                             dec_rd_valid;
  decbuf_t                          dec_rd_buf;
  logic       [DEC_ADDR_W-1:0]      dec_rd_word;
  logic       [DEC_WORD_W-1:0]      dec_rd_data;
  logic                             dec_free_valid;
  decbuf_t                          dec_free_buf;
  logic                             wdog_stuck;
  logic                             idle;

  // units under test
  apz_inner_siso u_inner_siso (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_start      (in_start),
      .i_start_slot (in_slot),
      .i_start_buf  (in_buf),
      .i_start_desc (in_desc),
      .i_start_first(in_first),
      .i_cancel     (in_cancel),
      .o_busy       (in_busy),
      .o_done       (in_done),
      .o_ch_rd_valid(ch_rd_valid),
      .o_ch_rd_buf  (ch_rd_buf),
      .o_ch_rd_row  (ch_rd_row),
      .i_ch_rd_sym  (ch_rd_sym),
      .o_il_rd_valid(in_rd_valid),
      .o_il_rd_slot (in_rd_slot),
      .o_il_rd_mode (in_rd_mode),
      .o_il_rd_sym  (in_rd_sym),
      .i_il_rd_llr  (in_rd_llr),
      .o_il_wr_valid(in_wr_valid),
      .o_il_wr_slot (in_wr_slot),
      .o_il_wr_mode (in_wr_mode),
      .o_il_wr_sym  (in_wr_sym),
      .o_il_wr_mask (in_wr_mask),
      .o_il_wr_llr  (in_wr_llr)
  );

  apz_outer_siso u_outer_siso (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_start      (out_start),
      .i_start_slot (out_slot),
      .i_start_dec  (out_dec),
      .i_start_desc (out_desc),
      .i_start_first(out_first),
      .i_cancel     (out_cancel),
      .o_busy       (out_busy),
      .o_done       (out_done),
      .o_ol_rd_valid(ol_rd_valid),
      .o_ol_rd_slot (ol_rd_slot),
      .o_ol_rd_rate (ol_rd_rate),
      .o_ol_rd_step (ol_rd_step),
      .i_ol_rd_llr  (ol_rd_llr),
      .i_ol_rd_pos  (ol_rd_pos),
      .i_ol_rd_use  (ol_rd_use),
      .o_ol_wr_valid(ol_wr_valid),
      .o_ol_wr_slot (ol_wr_slot),
      .o_ol_wr_pos  (ol_wr_pos),
      .o_ol_wr_mask (ol_wr_mask),
      .o_ol_wr_llr  (ol_wr_llr),
      .o_dec_valid  (dec_valid),
      .o_dec_buf    (dec_buf),
      .o_dec_step   (dec_step),
      .o_dec_bits   (dec_bits),
      .o_dec_use    (dec_use)
  );

  apz_ileave u_ileave (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_in_rd_valid(in_rd_valid),
      .i_in_rd_slot (in_rd_slot),
      .i_in_rd_mode (in_rd_mode),
      .i_in_rd_sym  (in_rd_sym),
      .o_in_rd_llr  (in_rd_llr),
      .i_in_wr_valid(in_wr_valid),
      .i_in_wr_slot (in_wr_slot),
      .i_in_wr_mode (in_wr_mode),
      .i_in_wr_sym  (in_wr_sym),
      .i_in_wr_mask (in_wr_mask),
      .i_in_wr_llr  (in_wr_llr),
      .i_ol_rd_valid(ol_rd_valid),
      .i_ol_rd_slot (ol_rd_slot),
      .i_ol_rd_rate (ol_rd_rate),
      .i_ol_rd_step (ol_rd_step),
      .o_ol_rd_llr  (ol_rd_llr),
      .o_ol_rd_pos  (ol_rd_pos),
      .o_ol_rd_use  (ol_rd_use),
      .i_ol_wr_valid(ol_wr_valid),
      .i_ol_wr_slot (ol_wr_slot),
      .i_ol_wr_pos  (ol_wr_pos),
      .i_ol_wr_mask (ol_wr_mask),
      .i_ol_wr_llr  (ol_wr_llr),
      .i_inj_arm    (1'b0),
      .i_inj_double (1'b0),
      .o_ecc_sec    (il_ecc_sec),
      .o_ecc_ded    (il_ecc_ded),
      .o_ecc_slot   (il_ecc_slot)
  );

  apz_iterctl u_iterctl (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_rdy_valid     (rdy_valid),
      .o_rdy_ready     (rdy_ready),
      .i_rdy_buf       (rdy_buf),
      .i_rdy_desc      (rdy_desc),
      .i_rdy_ovf_count (rdy_ovf_count),
      .i_rdy_sync_lost (rdy_sync_lost),
      .o_rel_valid     (rel_valid),
      .o_rel_buf       (rel_buf),
      .i_ch_ecc_sec    (1'b0),
      .i_ch_ecc_ded    (1'b0),
      .i_ch_ecc_buf    ('0),
      .i_il_ecc_sec    (il_ecc_sec),
      .i_il_ecc_ded    (il_ecc_ded),
      .i_il_ecc_slot   (il_ecc_slot),
      .o_in_start      (in_start),
      .o_in_slot       (in_slot),
      .o_in_buf        (in_buf),
      .o_in_desc       (in_desc),
      .o_in_first      (in_first),
      .o_in_cancel     (in_cancel),
      .i_in_busy       (in_busy),
      .i_in_done       (in_done),
      .o_out_start     (out_start),
      .o_out_slot      (out_slot),
      .o_out_dec       (out_dec),
      .o_out_desc      (out_desc),
      .o_out_first     (out_first),
      .o_out_cancel    (out_cancel),
      .i_out_busy      (out_busy),
      .i_out_done      (out_done),
      .i_dec_valid     (dec_valid),
      .i_dec_buf       (dec_buf),
      .i_dec_step      (dec_step),
      .i_dec_bits      (dec_bits),
      .i_dec_use       (dec_use),
      .o_cmp_valid     (cmp_valid),
      .i_cmp_ready     (cmp_ready),
      .o_cmp           (cmp),
      .i_dec_rd_valid  (dec_rd_valid),
      .i_dec_rd_buf    (dec_rd_buf),
      .i_dec_rd_word   (dec_rd_word),
      .o_dec_rd_data   (dec_rd_data),
      .i_dec_free_valid(dec_free_valid),
      .i_dec_free_buf  (dec_free_buf),
      .i_accept        (accept_r),
      .i_accept_job    (accept_job_r),
      .i_abort         (1'b0),
      .i_abort_job     ('0),
      .i_wdog_cycles   (32'(WDOG_LIMIT)),
      .o_wdog_stuck    (wdog_stuck),
      .o_idle          (idle)
  );

  // geometry from the specification
  function automatic int symbols_of(input int m);
    return N_CODED / m;
  endfunction

  function automatic int segments_of(input int m);
    return (m <= 6) ? 64 / (1 << m) : 1;
  endfunction

  function automatic int steps_of(input int rate23);
    return (rate23 != 0) ? T_RATE23 : T_RATE12;
  endfunction

  function automatic int engine_steps(input int rate23);
    return (steps_of(rate23) + N_OUTER - 1) / N_OUTER;
  endfunction

  function automatic int words_of(input int rate23);
    return ((rate23 != 0 ? DATA_BYTES_RATE23 : DATA_BYTES_RATE12) + 15) / 16;
  endfunction

  // results
  int passed;
  int failed;
  int reports;
  int mismatches;
  int stray_errors;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic void mismatch(input string what);
    mismatches++;
    if (reports < MAX_REPORT) $display("MISMATCH cycle %0d: %s", cycle, what);
    reports++;
  endfunction

  // a protocol error outside any pass or record, counted by one check at the end
  function automatic void stray(input string what);
    stray_errors++;
    mismatch(what);
  endfunction

  // codeword plan
  string test_name;
  int seed_base;
  int n_cw;
  int fill_cycles;
  int dma_stall_pct;
  int dma_hold_after;
  int dma_hold_cycles;
  int plan_m[MAX_CW];
  int plan_rate[MAX_CW];
  int plan_ks[MAX_CW];
  int plan_kb[MAX_CW];
  int plan_burst[MAX_CW];
  int plan_limit[MAX_CW];
  int plan_early[MAX_CW];
  int plan_mask[MAX_CW];
  int plan_dead[MAX_CW];

  function automatic void plan(input int m, input int rate23, input int ks, input int kb,
                               input int burst_ppm, input int limit, input int early);
    plan_m[n_cw] = m;
    plan_rate[n_cw] = rate23;
    plan_ks[n_cw] = ks;
    plan_kb[n_cw] = kb;
    plan_burst[n_cw] = burst_ppm;
    plan_limit[n_cw] = limit;
    plan_early[n_cw] = early;
    plan_mask[n_cw] = 1;
    plan_dead[n_cw] = 0;
    n_cw++;
  endfunction

  // several apertures, each weaker than the last and with dead time of its own
  function automatic void plan_ap(input int m, input int rate23, input int mask, input int ks,
                                  input int kb, input int burst_ppm, input int dead,
                                  input int limit, input int early);
    plan(m, rate23, ks, kb, burst_ppm, limit, early);
    plan_mask[n_cw-1] = mask;
    plan_dead[n_cw-1] = dead;
  endfunction

  function automatic int ap_ks(input int c, input int a);
    return plan_ks[c] - 150 * a;
  endfunction

  function automatic int ap_kb(input int c, input int a);
    return plan_kb[c] + 2 * a;
  endfunction

  // codewords and the model's decode of each
  int cw_h[MAX_CW];
  int cw_seed[MAX_CW];
  desc_t cw_desc[MAX_CW];
  int cw_iters[MAX_CW];
  int cw_crc[MAX_CW];
  int cw_ovf[MAX_CW];
  int cw_slot[MAX_CW];
  int cw_decbuf[MAX_CW];
  int cw_in_passes[MAX_CW];
  int cw_out_passes[MAX_CW];
  int cw_released[MAX_CW];
  int cw_recorded[MAX_CW];
  int cw_dec_errors[MAX_CW];

  function automatic void make_codeword(input int c);
    int h;
    int scale[N_APERTURE_MAX];
    int erase[N_APERTURE_MAX];
    h = apz_m_new(plan_m[c], plan_rate[c], int'(NZ_MAX), int'(LLR_W), int'(SM_W), int'(N_OUTER),
                  int'(WIN_LEN));
    if (h < 0) $fatal(1, "apz_m_new refused codeword %0d", c);
    cw_seed[c] = seed_base + 17 * c;
    apz_m_data_random(h, cw_seed[c]);
    apz_m_encode(h);
    apz_m_ap_enable(h, plan_mask[c]);

    // an aperture that is not enabled has a job the design must ignore
    for (int a = 0; a < N_APERTURE_MAX; a++) begin
      if (plan_mask[c][a]) begin
        apz_m_channel_ap(h, a, cw_seed[c] + 1 + 1000 * a, ap_ks(c, a), ap_kb(c, a),
                         plan_burst[c], 12, (a == 0) ? 0 : plan_dead[c] + a % 2);
        scale[a] = apz_m_nominal_scale(ap_ks(c, a), ap_kb(c, a));
        erase[a] = apz_m_nominal_erase(ap_ks(c, a));
      end else begin
        scale[a] = 40 + 3 * a + c;
        erase[a] = 500 + 100 * a + c;
      end
      apz_m_set_job_ap(h, a, scale[a], erase[a]);
    end
    apz_m_compress(h);
    apz_m_dec_init_ap(h);
    cw_h[c] = h;
    cw_iters[c] = apz_m_decode(h, plan_limit[c], plan_early[c]);
    cw_crc[c] = apz_m_crc_ok(h, 2 * cw_iters[c]);
    cw_ovf[c] = apz_m_cs_ovf_count(h);
    cw_desc[c] = '0;
    cw_desc[c].seq = seq_t'(SEQ_BASE + seq_t'(c));
    cw_desc[c].job = job_t'(8'h40 + c / 4);
    cw_desc[c].mode = mode_e'(plan_m[c] - 4);
    cw_desc[c].rate = rate_e'(plan_rate[c]);
    cw_desc[c].iter_limit = iter_t'(plan_limit[c]);
    cw_desc[c].early_stop = plan_early[c] != 0;
    for (int a = 0; a < N_APERTURE_MAX; a++) begin
      cw_desc[c].scale[a] = scale_t'(scale[a]);
      cw_desc[c].erase[a] = erase_t'(erase[a]);
    end
    cw_slot[c] = -1;
    cw_decbuf[c] = -1;
    cw_in_passes[c] = 0;
    cw_out_passes[c] = 0;
    cw_released[c] = 0;
    cw_recorded[c] = 0;
    cw_dec_errors[c] = 0;
    $display("codeword %0d: seq %0d M %0d rate %s seed %0d ks %0d kb %0d limit %0d early stop %0d",
             c, cw_desc[c].seq, 1 << plan_m[c], plan_rate[c] != 0 ? "2/3" : "1/2", cw_seed[c],
             plan_ks[c], plan_kb[c], plan_limit[c], plan_early[c]);
    if (plan_mask[c] != 1) begin
      $display("  apertures %04b, dead time %0d slots", plan_mask[c], plan_dead[c]);
    end
    $display("  model: %0d iterations, crc %0d, %0d overflowed symbols", cw_iters[c], cw_crc[c],
             cw_ovf[c]);
  endfunction

  // channel store
  sym_t chs_mem[N_CHBUF][ROWS*ROW_SYMS];
  int buf_state[N_CHBUF];
  int buf_cw[N_CHBUF];
  int filling;
  int fill_wait;
  int next_fill;
  int next_offer;

  function automatic void load_channel(input int b, input int c);
    int h;
    h = cw_h[c];
    for (int k = 0; k < symbols_of(plan_m[c]); k++) begin
      sym_t sym;
      for (int n = 0; n < int'(NZ_MAX); n++) begin
        sym.pairs[n].slot   = slot_t'(apz_m_cs_pair_slot(h, k, n));
        sym.pairs[n].metric = pair_metric_t'(apz_m_cs_pair_metric(h, k, n));
      end
      for (int a = 0; a < N_APERTURE_MAX; a++) begin
        sym.spans[a].valid = apz_m_cs_span_valid_ap(h, k, a) != 0;
        sym.spans[a].first = slot_t'(apz_m_cs_span_first_ap(h, k, a));
        sym.spans[a].last  = slot_t'(apz_m_cs_span_last_ap(h, k, a));
      end
      sym.overflow = apz_m_cs_overflow(h, k) != 0;
      chs_mem[b][k]  = sym;
    end
  endfunction

  // oldest filled codeword, in acceptance order
  always_comb begin
    rdy_valid = 1'b0;
    rdy_buf = '0;
    rdy_desc = '0;
    rdy_ovf_count = '0;
    for (int b = 0; b < N_CHBUF; b++) begin
      if (buf_state[b] == BUF_READY && buf_cw[b] == next_offer) begin
        rdy_valid = 1'b1;
        rdy_buf = chbuf_t'(b);
        rdy_desc = cw_desc[next_offer];
        rdy_ovf_count = OVF_CNT_W'(cw_ovf[next_offer]);
      end
    end
  end

  assign rdy_sync_lost = 1'b0;

  // acceptance of a codeword at the start of its fill, as the ingest's descriptor take
  logic accept_r;
  job_t accept_job_r;

  // siso tracking, written by the snoop block below
  int in_cw;
  int in_pass;
  bit in_active;
  bit in_compare;
  int out_cw;
  int out_pass;
  bit out_active;
  bit out_compare;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < N_CHBUF; b++) begin
        buf_state[b] <= BUF_FREE;
        buf_cw[b] <= -1;
      end
      filling <= -1;
      fill_wait <= 0;
      next_fill <= 0;
      next_offer <= 0;
      accept_r <= 1'b0;
      accept_job_r <= '0;
    end else begin
      accept_r <= 1'b0;
      // acceptance
      if (rdy_valid && rdy_ready) begin
        buf_state[rdy_buf] <= BUF_HELD;
        next_offer <= next_offer + 1;
      end

      // release
      if (rel_valid) begin
        int b;
        int c;
        b = int'(rel_buf);
        if (b >= int'(N_CHBUF) || buf_state[b] != BUF_HELD) begin
          check(1'b0, $sformatf("release of channel buffer %0d, which holds no codeword", b));
        end else begin
          c = buf_cw[b];
          cw_released[c]++;
          check(!(in_active && in_cw == c), $sformatf(
                "codeword %0d released while the inner siso runs on it", c));
          buf_state[b] <= BUF_FREE;
        end
      end

      // refill, one buffer at a time as the front end would
      if (filling >= 0) begin
        if (fill_wait == 0) begin
          buf_state[filling] <= BUF_READY;
          filling <= -1;
        end else begin
          fill_wait <= fill_wait - 1;
        end
      end else if (next_fill < n_cw) begin
        int start;
        int pick;
        start = $urandom_range(N_CHBUF - 1, 0);
        pick  = -1;
        for (int i = 0; i < N_CHBUF; i++) begin
          int b;
          b = (start + i) % N_CHBUF;
          if (pick < 0 && buf_state[b] == BUF_FREE && !(rel_valid && int'(rel_buf) == b)) pick = b;
        end
        if (pick >= 0) begin
          make_codeword(next_fill);
          load_channel(pick, next_fill);
          accept_r <= 1'b1;
          accept_job_r <= cw_desc[next_fill].job;
          buf_cw[pick] <= next_fill;
          buf_state[pick] <= BUF_FILLING;
          filling <= pick;
          fill_wait <= fill_cycles;
          next_fill <= next_fill + 1;
        end
      end

      // row reads come only from the codeword the inner siso runs
      if (ch_rd_valid) begin
        int b;
        b = int'(ch_rd_buf);
        if (b >= int'(N_CHBUF) || buf_state[b] != BUF_HELD || !in_active ||
            buf_cw[b] != in_cw) begin
          stray($sformatf(
                "row %0d read from channel buffer %0d, not the running codeword's", ch_rd_row, b));
        end else if (int'(ch_rd_row) >= symbols_of(plan_m[in_cw]) / int'(ROW_SYMS)) begin
          stray($sformatf("codeword %0d: row %0d read past the codeword", in_cw, ch_rd_row));
        end
      end
    end
  end

  // row read port, CHS_RD_LAT cycles
  logic [CHS_RD_LAT-1:0] chs_valid_q;
  chbuf_t chs_buf_q[CHS_RD_LAT];
  row_t chs_row_q[CHS_RD_LAT];

  always_ff @(posedge clk) begin
    chs_valid_q  <= {chs_valid_q[CHS_RD_LAT-2:0], ch_rd_valid};
    chs_buf_q[0] <= ch_rd_buf;
    chs_row_q[0] <= ch_rd_row;
    for (int i = 1; i < CHS_RD_LAT; i++) begin
      chs_buf_q[i] <= chs_buf_q[i-1];
      chs_row_q[i] <= chs_row_q[i-1];
    end
  end

  // idle cycles return noise, which the design must ignore
  always_comb begin
    for (int q = 0; q < ROW_SYMS; q++) begin
      if (chs_valid_q[CHS_RD_LAT-1] && int'(chs_buf_q[CHS_RD_LAT-1]) < int'(N_CHBUF)) begin
        ch_rd_sym[q] = chs_mem[chs_buf_q[CHS_RD_LAT-1]][4*int'(chs_row_q[CHS_RD_LAT-1])+q];
      end else begin
        ch_rd_sym[q] = sym_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
      end
    end
  end

  // siso passes against the model's passes
  byte in_written[N_CODED];
  byte out_written[N_CODED];
  byte dec_written[T_RATE23];
  int pass_errors_in;
  int pass_errors_out;
  int in_start_cycle;
  int out_start_cycle;
  longint compared;
  int overlap_cycles;
  int in_busy_cycles;
  int out_busy_cycles;
  int inner_passes_run;
  int outer_passes_run;
  int first_overlap;

  function automatic int cw_of_seq(input seq_t seq);
    int c;
    c = int'(seq_t'(seq - SEQ_BASE));
    return (c < next_offer) ? c : -1;
  endfunction

  function automatic string pass_name(input int c, input int p);
    return $sformatf(
        "seed %0d codeword %0d (M %0d rate %s) pass %0d",
        cw_seed[c],
        c,
        1 << plan_m[c],
        plan_rate[c] != 0 ? "2/3" : "1/2",
        p
    );
  endfunction

  function automatic void start_inner();
    int c;
    int p;
    bit ok;
    c  = cw_of_seq(in_desc.seq);
    ok = 1'b1;
    if (in_active) check(1'b0, "inner start while a pass runs");
    if (c < 0) begin
      check(1'b0, $sformatf("inner start with sequence %0d of no accepted codeword", in_desc.seq));
      in_active = 1'b1;
      in_compare = 1'b0;
      in_cw = -1;
      return;
    end
    p = 2 * cw_in_passes[c] + 1;
    cw_in_passes[c]++;
    if (in_desc != cw_desc[c]) ok = 1'b0;
    if (in_first != (p == 1)) ok = 1'b0;
    if (int'(in_buf) >= int'(N_CHBUF) || buf_cw[in_buf] != c || buf_state[in_buf] != BUF_HELD) begin
      ok = 1'b0;
    end
    if (p == 1) begin
      if (out_active && out_cw >= 0 && cw_slot[out_cw] == int'(in_slot)) ok = 1'b0;
      cw_slot[c] = int'(in_slot);
    end else if (cw_slot[c] != int'(in_slot)) begin
      ok = 1'b0;
    end
    if (p > 1 && cw_out_passes[c] != cw_in_passes[c] - 1) ok = 1'b0;
    if (out_active && out_cw == c) ok = 1'b0;
    check(ok, $sformatf(
          "inner start of %s: desc %0b first %0b buffer %0d slot %0d",
          pass_name(
              c, p
          ),
          in_desc == cw_desc[c],
          in_first,
          in_buf,
          in_slot
          ));
    in_cw = c;
    in_pass = p;
    in_active = 1'b1;
    in_compare = p <= apz_m_dec_passes(cw_h[c]);
    if (!in_compare) check(1'b0, $sformatf("%s runs past the model's decode", pass_name(c, p)));
    pass_errors_in = 0;
    in_start_cycle = cycle;
    for (int y = 0; y < N_CODED; y++) in_written[y] = 0;
  endfunction

  function automatic void start_outer();
    int c;
    int p;
    bit ok;
    c  = cw_of_seq(out_desc.seq);
    ok = 1'b1;
    if (out_active) check(1'b0, "outer start while a pass runs");
    if (c < 0) begin
      check(1'b0, $sformatf("outer start with sequence %0d of no accepted codeword", out_desc.seq));
      out_active = 1'b1;
      out_compare = 1'b0;
      out_cw = -1;
      return;
    end
    p = 2 * (cw_out_passes[c] + 1);
    cw_out_passes[c]++;
    if (out_desc != cw_desc[c]) ok = 1'b0;
    if (out_first != (p == 2)) ok = 1'b0;
    if (cw_slot[c] != int'(out_slot)) ok = 1'b0;
    if (cw_in_passes[c] != cw_out_passes[c]) ok = 1'b0;
    if (in_active && in_cw == c) ok = 1'b0;
    check(ok, $sformatf(
          "outer start of %s: desc %0b first %0b slot %0d",
          pass_name(
              c, p
          ),
          out_desc == cw_desc[c],
          out_first,
          out_slot
          ));
    cw_decbuf[c] = int'(out_dec);
    out_cw = c;
    out_pass = p;
    out_active = 1'b1;
    out_compare = p <= apz_m_dec_passes(cw_h[c]);
    if (!out_compare) check(1'b0, $sformatf("%s runs past the model's decode", pass_name(c, p)));
    pass_errors_out = 0;
    out_start_cycle = cycle;
    for (int y = 0; y < N_CODED; y++) out_written[y] = 0;
    for (int t = 0; t < int'(T_RATE23); t++) dec_written[t] = 0;
  endfunction

  function automatic void inner_write();
    int c;
    int m;
    int h;
    c = in_cw;
    m = plan_m[c];
    h = cw_h[c];
    if (in_wr_slot != slot_id_t'(cw_slot[c]) || in_wr_mode != mode_e'(m - 4)) begin
      pass_errors_in++;
      mismatch($sformatf(
               "%s: inner write to slot %0d mode %0d", pass_name(c, in_pass), in_wr_slot, in_wr_mode
               ));
    end
    for (int n = 0; n < int'(IL_LANES); n++) begin
      if (in_wr_mask[n]) begin
        int y;
        int expected;
        int got;
        if (n >= segments_of(m) * m) begin
          pass_errors_in++;
          mismatch($sformatf("%s: inner write on unused lane %0d", pass_name(c, in_pass), n));
          continue;
        end
        y = m * int'(in_wr_sym[n/m]) + n % m;
        if (y >= int'(N_CODED)) begin
          pass_errors_in++;
          mismatch($sformatf("%s: inner write past the codeword, y %0d", pass_name(c, in_pass), y));
          continue;
        end
        expected = apz_m_ext(h, in_pass, y);
        got = int'(in_wr_llr[n]);
        compared++;
        in_written[y]++;
        if (got != expected) begin
          pass_errors_in++;
          mismatch($sformatf(
                   "%s: inner extrinsic y %0d (symbol %0d bit %0d) expected %0d got %0d",
                   pass_name(
                       c, in_pass
                   ),
                   y,
                   y / m,
                   y % m,
                   expected,
                   got
                   ));
        end
      end
    end
  endfunction

  function automatic void outer_write();
    int c;
    int h;
    c = out_cw;
    h = cw_h[c];
    if (ol_wr_slot != slot_id_t'(cw_slot[c])) begin
      pass_errors_out++;
      mismatch($sformatf("%s: outer write to slot %0d", pass_name(c, out_pass), ol_wr_slot));
    end
    for (int e = 0; e < int'(N_OUTER); e++) begin
      for (int b = 0; b < 2; b++) begin
        if (ol_wr_mask[e][b]) begin
          int y;
          int expected;
          int got;
          y = int'(ol_wr_pos[e][b]);
          if (y >= int'(N_CODED)) begin
            pass_errors_out++;
            mismatch($sformatf("%s: outer write past the codeword, y %0d", pass_name(c, out_pass), y
                     ));
            continue;
          end
          expected = apz_m_ext(h, out_pass, y);
          got = int'(ol_wr_llr[e][b]);
          compared++;
          out_written[y]++;
          if (got != expected) begin
            pass_errors_out++;
            mismatch($sformatf(
                     "%s: outer extrinsic y %0d (engine %0d bit c%0d) expected %0d got %0d",
                     pass_name(
                         c, out_pass
                     ),
                     y,
                     e,
                     b,
                     expected,
                     got
                     ));
          end
        end
      end
    end
  endfunction

  function automatic void outer_decisions();
    int c;
    int h;
    int steps;
    int seg;
    c = out_cw;
    h = cw_h[c];
    steps = steps_of(plan_rate[c]);
    seg = engine_steps(plan_rate[c]);
    if (dec_buf != decbuf_t'(cw_decbuf[c])) begin
      pass_errors_out++;
      mismatch($sformatf(
               "%s: decisions to buffer %0d, pass started with %0d",
               pass_name(
                   c, out_pass
               ),
               dec_buf,
               cw_decbuf[c]
               ));
    end
    for (int e = 0; e < int'(N_OUTER); e++) begin
      int t;
      t = seg * e + int'(dec_step);
      if (dec_use[e] != (t < steps && int'(dec_step) < seg)) begin
        pass_errors_out++;
        mismatch($sformatf(
                 "%s: decision use of engine %0d step %0d is %0b",
                 pass_name(
                     c, out_pass
                 ),
                 e,
                 dec_step,
                 dec_use[e]
                 ));
      end else if (dec_use[e]) begin
        int expected;
        expected = apz_m_dec_bit(h, out_pass, t);
        dec_written[t]++;
        if (int'(dec_bits[e]) != expected) begin
          pass_errors_out++;
          mismatch($sformatf(
                   "%s: decision u_%0d expected %0d got %0d",
                   pass_name(
                       c, out_pass
                   ),
                   t,
                   expected,
                   dec_bits[e]
                   ));
        end
      end
    end
  endfunction

  function automatic void finish_inner();
    int missing;
    missing = 0;
    if (in_compare) begin
      for (int y = 0; y < N_CODED; y++) if (in_written[y] != 1) missing++;
      if (missing != 0) begin
        mismatch($sformatf(
                 "%s: %0d positions not written exactly once", pass_name(in_cw, in_pass), missing));
      end
      check(pass_errors_in == 0 && missing == 0, $sformatf(
            "inner %s: %0d mismatches, %0d cycles",
            pass_name(
                in_cw, in_pass
            ),
            pass_errors_in,
            cycle - in_start_cycle
            ));
    end
    inner_passes_run++;
    in_active = 1'b0;
  endfunction

  function automatic void finish_outer();
    int missing;
    int missing_dec;
    missing = 0;
    missing_dec = 0;
    if (out_compare) begin
      for (int y = 0; y < N_CODED; y++) if (out_written[y] != 1) missing++;
      for (int t = 0; t < steps_of(plan_rate[out_cw]); t++) if (dec_written[t] != 1) missing_dec++;
      if (missing != 0 || missing_dec != 0) begin
        mismatch($sformatf(
                 "%s: %0d positions and %0d decisions not written exactly once",
                 pass_name(
                     out_cw, out_pass
                 ),
                 missing,
                 missing_dec
                 ));
      end
      check(pass_errors_out == 0 && missing == 0 && missing_dec == 0, $sformatf(
            "outer %s: %0d mismatches, %0d cycles",
            pass_name(
                out_cw, out_pass
            ),
            pass_errors_out,
            cycle - out_start_cycle
            ));
    end
    outer_passes_run++;
    out_active = 1'b0;
  endfunction

  // a pass's writes retire no later than its done, and the next start follows the done
  always @(posedge clk) begin
    if (!rst_n) begin
      in_active = 1'b0;
      out_active = 1'b0;
      in_compare = 1'b0;
      out_compare = 1'b0;
      in_cw = -1;
      out_cw = -1;
    end else begin
      if (in_cancel || out_cancel) stray("cancel without an abort, watchdog or ecc error");
      if (in_wr_valid) begin
        if (!in_active) stray("inner write outside a pass");
        else if (in_compare) inner_write();
      end
      if (ol_wr_valid) begin
        if (!out_active) stray("outer write outside a pass");
        else if (out_compare) outer_write();
      end
      if (dec_valid) begin
        if (!out_active) stray("decision outside an outer pass");
        else if (out_compare) outer_decisions();
      end
      if (in_done) begin
        if (!in_active) check(1'b0, "inner done without a pass");
        else finish_inner();
      end
      if (out_done) begin
        if (!out_active) check(1'b0, "outer done without a pass");
        else finish_outer();
      end
      if (in_start) start_inner();
      if (out_start) start_outer();

      if (in_busy) in_busy_cycles++;
      if (out_busy) out_busy_cycles++;
      if (in_active && out_active && in_cw != out_cw) begin
        if (overlap_cycles == 0) first_overlap = cycle;
        overlap_cycles++;
      end
    end
  end

  // output dma
  int dma_state;
  int dma_cw;
  int dma_issue;
  int dma_recv;
  int dma_words;
  decbuf_t dma_buf;
  int records;
  int hold_until;
  longint handover[MAX_CW];
  logic [DEC_RD_LAT-1:0] dec_q_valid;
  int dec_q_word[DEC_RD_LAT];

  function automatic logic [DEC_WORD_W-1:0] expected_word(input int c, input int w);
    logic [DEC_WORD_W-1:0] word;
    int p;
    word = '0;
    p = 2 * cw_iters[c];
    if (p < 2 || p > apz_m_dec_passes(cw_h[c])) return word;
    for (int b = 0; b < 16; b++) begin
      int idx;
      idx = 16 * w + b;
      if (idx < apz_m_data_bytes(cw_h[c])) begin
        for (int k = 0; k < 8; k++) word[8*b+7-k] = apz_m_dec_bit(cw_h[c], p, 8 * idx + k) != 0;
      end
    end
    return word;
  endfunction

  function automatic logic [DEC_WORD_W-1:0] data_mask(input int c, input int w);
    logic [DEC_WORD_W-1:0] mask;
    mask = '0;
    for (int b = 0; b < 16; b++) if (16 * w + b < apz_m_data_bytes(cw_h[c])) mask[8*b+:8] = 8'hff;
    return mask;
  endfunction

  function automatic void check_record(input cw_result_t rec);
    int c;
    int want_good;
    string got;
    c = records;
    got = $sformatf(
        "seq %0d iters %0d crc %0b good %0b ovf %0d",
        rec.desc.seq,
        rec.iters,
        rec.crc_ok,
        rec.good,
        rec.ovf_count
    );
    got = {
      got,
      $sformatf(
          " sec %0b ded %0b wdog %0b abort %0b sync %0b data %0b",
          rec.ecc_sec,
          rec.ecc_ded,
          rec.watchdog,
          rec.aborted,
          rec.sync_lost,
          rec.has_data
      )
    };
    if (c >= n_cw) begin
      check(1'b0, $sformatf("record beyond the %0d codewords: %s", n_cw, got));
      return;
    end
    check(rec.desc.seq == cw_desc[c].seq, $sformatf(
          "record %0d in order: expected seq %0d, %s", c, cw_desc[c].seq, got));
    want_good = (cw_crc[c] != 0 && cw_ovf[c] == 0) ? 1 : 0;
    cw_recorded[c]++;
    check(
        rec.desc == cw_desc[c] && int'(rec.iters) == cw_iters[c] && int'(rec.crc_ok) == cw_crc[c]
          && int'(rec.good) == want_good && int'(rec.ovf_count) == cw_ovf[c] && !rec.ecc_sec &&
          !rec.ecc_ded && !rec.watchdog && !rec.aborted && !rec.sync_lost && rec.has_data,
        $sformatf(
        "record of seed %0d codeword %0d: expected iters %0d crc %0d good %0d ovf %0d, %s",
        cw_seed[c],
        c,
        cw_iters[c],
        cw_crc[c],
        want_good,
        cw_ovf[c],
        got
        ));
    check(
        cw_in_passes[c] == cw_iters[c] && cw_out_passes[c] == cw_iters[c] &&
          !(in_active && in_cw == c) && !(out_active && out_cw == c),
        $sformatf(
        "codeword %0d ran %0d inner and %0d outer passes, model %0d iterations",
        c,
        cw_in_passes[c],
        cw_out_passes[c],
        cw_iters[c]
        ));
    if (rec.has_data) begin
      check(int'(rec.decbuf) == cw_decbuf[c], $sformatf(
            "codeword %0d record names decision buffer %0d, last outer pass wrote %0d",
            c,
            rec.decbuf,
            cw_decbuf[c]
            ));
    end
  endfunction

  always @(posedge clk) begin
    dec_q_valid   <= {dec_q_valid[DEC_RD_LAT-2:0], dec_rd_valid};
    dec_q_word[0] <= int'(dec_rd_word);
    for (int i = 1; i < DEC_RD_LAT; i++) dec_q_word[i] <= dec_q_word[i-1];
    if (!rst_n) begin
      dma_state <= DMA_IDLE;
      cmp_ready <= 1'b0;
      dec_rd_valid <= 1'b0;
      dec_rd_buf <= '0;
      dec_rd_word <= '0;
      dec_free_valid <= 1'b0;
      dec_free_buf <= '0;
      records <= 0;
      hold_until <= 0;
    end else begin
      case (dma_state)
        DMA_IDLE: begin
          if (cmp_valid && cmp_ready) begin
            handover[records] = cycle;
            check_record(cmp);
            dma_cw  <= records;
            records <= records + 1;
            if (records + 1 == dma_hold_after) hold_until <= cycle + dma_hold_cycles;
            cmp_ready <= 1'b0;
            if (cmp.has_data) begin
              dma_state <= DMA_READ;
              dma_buf   <= cmp.decbuf;
              dma_issue <= 0;
              dma_recv  <= 0;
              dma_words <= (records < n_cw) ? words_of(plan_rate[records]) : 1;
            end
          end else begin
            cmp_ready <= cycle >= hold_until && int'($urandom_range(99, 0)) >= dma_stall_pct;
          end
        end
        DMA_READ: begin
          if (dma_issue < dma_words && int'($urandom_range(99, 0)) >= dma_stall_pct) begin
            dec_rd_valid <= 1'b1;
            dec_rd_buf <= dma_buf;
            dec_rd_word <= DEC_ADDR_W'(dma_issue);
            dma_issue <= dma_issue + 1;
          end else begin
            dec_rd_valid <= 1'b0;
            dec_rd_word  <= DEC_ADDR_W'($urandom());
          end
          if (dec_q_valid[DEC_RD_LAT-1]) begin
            logic [DEC_WORD_W-1:0] mask;
            logic [DEC_WORD_W-1:0] want;
            int w;
            w = dec_q_word[DEC_RD_LAT-1];
            if (dma_cw < n_cw) begin
              mask = data_mask(dma_cw, w);
              want = expected_word(dma_cw, w);
              if ((dec_rd_data & mask) != want) begin
                mismatch($sformatf(
                         "seed %0d codeword %0d decision word %0d: expected %h got %h",
                         cw_seed[dma_cw],
                         dma_cw,
                         w,
                         want,
                         dec_rd_data & mask
                         ));
                cw_dec_errors[dma_cw]++;
              end
            end
            if (dma_recv + 1 == dma_words) begin
              if (dma_cw < n_cw) begin
                check(cw_dec_errors[dma_cw] == 0, $sformatf(
                      "decisions of seed %0d codeword %0d read by the dma: %0d words differ",
                      cw_seed[dma_cw],
                      dma_cw,
                      cw_dec_errors[dma_cw]
                      ));
              end
              dma_state <= DMA_FREE;
              dec_free_valid <= 1'b1;
              dec_free_buf <= dma_buf;
            end
            dma_recv <= dma_recv + 1;
          end
        end
        default: begin
          dec_free_valid <= 1'b0;
          dma_state <= DMA_IDLE;
        end
      endcase
    end
  end

  // completion handshake
  property p_cmp_stable;
    @(posedge clk) disable iff (!rst_n) cmp_valid && !cmp_ready |=> cmp_valid && $stable(
        cmp
    );
  endproperty
  a_cmp_stable :
  assert property (p_cmp_stable)
  else $error("completion changed before it was taken");

  property p_in_start_idle;
    @(posedge clk) disable iff (!rst_n) in_start |-> !in_busy;
  endproperty
  a_in_start_idle :
  assert property (p_in_start_idle)
  else $error("inner start while busy");

  property p_out_start_idle;
    @(posedge clk) disable iff (!rst_n) out_start |-> !out_busy;
  endproperty
  a_out_start_idle :
  assert property (p_out_start_idle)
  else $error("outer start while busy");

  // cycle watchdog
  int last_progress;
  int last_records;

  function automatic void summary();
    $display("%0d extrinsics compared, %0d inner and %0d outer passes, %0d mismatches", compared,
             inner_passes_run, outer_passes_run, mismatches);
    $display("%0d passed, %0d failed", passed, failed);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (records != last_records) begin
      last_records  <= records;
      last_progress <= cycle;
    end else if (rst_n && cycle - last_progress > PROGRESS_LIMIT) begin
      check(1'b0, $sformatf(
            "watchdog: no record for %0d cycles after %0d records", PROGRESS_LIMIT, records));
      summary();
      $fatal(1, "watchdog");
    end
  end

  // plans
  task automatic plan_core();
    // M = 16 rate 1/2, early stop on and off, a failing codeword and one with overflows and
    // erasures
    plan(4, 0, 1200, 10, 0, 16, 1);
    plan(4, 0, 1300, 10, 0, 8, 1);
    plan(4, 0, 1200, 10, 0, 6, 0);
    plan(4, 0, 1000, 20, 0, 5, 1);
    plan(4, 0, 1500, 50, 2000, 16, 1);
    plan(4, 0, 1300, 10, 0, 10, 0);

    // the other orders and rate 2/3, mixed in flight
    plan(4, 1, 1900, 10, 0, 12, 1);
    plan(5, 0, 1300, 5, 0, 8, 1);
    plan(6, 1, 2200, 3, 0, 8, 1);
    plan(7, 0, 1600, 2, 0, 6, 0);
    plan(5, 1, 2200, 5, 1000, 8, 1);
    plan(6, 0, 1400, 3, 0, 8, 1);
    plan(7, 1, 2200, 2, 0, 8, 1);
    plan(4, 0, 1300, 10, 0, 4, 1);

    // a strong channel passes its crc at the first iteration, and runs to the limit without
    // early stopping
    plan(4, 0, 6000, 5, 0, 8, 1);
    plan(4, 0, 6000, 5, 0, 3, 0);

    // weak apertures combined, with dead time and bursts, at three orders
    plan_ap(4, 0, 4'b1111, 900, 20, 3000, 1, 8, 1);
    plan_ap(6, 1, 4'b0101, 1300, 5, 2000, 2, 8, 1);
    plan_ap(7, 0, 4'b1110, 1400, 3, 0, 1, 6, 0);
  endtask

  task automatic plan_throughput();
    for (int i = 0; i < 8; i++) plan(4, 0, 1200, 10, 0, 8, 0);
  endtask

  initial begin
    int avg_first;
    rst_n = 1'b0;
    passed = 0;
    failed = 0;
    reports = 0;
    mismatches = 0;
    stray_errors = 0;
    n_cw = 0;
    cycle = 0;
    compared = 0;
    overlap_cycles = 0;
    first_overlap = -1;
    in_busy_cycles = 0;
    out_busy_cycles = 0;
    inner_passes_run = 0;
    outer_passes_run = 0;
    last_progress = 0;
    last_records = 0;
    dma_hold_after = -1;
    dma_hold_cycles = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "core";
    if (!$value$plusargs("seed=%d", seed_base)) seed_base = 11;
    if (test_name == "throughput") begin
      plan_throughput();
      fill_cycles   = 0;
      dma_stall_pct = 0;
    end else begin
      plan_core();
      fill_cycles = 600;
      dma_stall_pct = 30;

      // a long dma stall lets the finished codewords back up into the decision buffers
      dma_hold_after = 2;
      dma_hold_cycles = 20000;
    end
    void'($value$plusargs("fill=%d", fill_cycles));
    void'($value$plusargs("stall=%d", dma_stall_pct));
    $display("test %s: %0d codewords, seed %0d, fill %0d cycles, dma stall %0d%%", test_name, n_cw,
             seed_base, fill_cycles, dma_stall_pct);

    repeat (8) @(negedge clk);
    rst_n = 1'b1;

    while (records < n_cw) @(negedge clk);
    repeat (IDLE_WAIT) @(negedge clk);

    // every codeword once, nothing left behind
    for (int c = 0; c < n_cw; c++) begin
      check(
          cw_released[c] == 1 && cw_recorded[c] == 1, $sformatf(
          "codeword %0d: released %0d times, recorded %0d times", c, cw_released[c], cw_recorded[c]
          ));
    end
    check(stray_errors == 0, $sformatf(
          "%0d reads, writes or cancels outside the protocol", stray_errors));
    check(!cmp_valid, "no completion beyond the codewords");
    check(idle && !in_busy && !out_busy && !in_active && !out_active,
          "controller idle and both sisos free at the end");
    check(!wdog_stuck, "no stuck cancel");
    for (int b = 0; b < N_CHBUF; b++) begin
      check(buf_state[b] == BUF_FREE, $sformatf("channel buffer %0d free at the end", b));
    end

    $display("overlap: %0d cycles with the sisos on different codewords, first at cycle %0d",
             overlap_cycles, first_overlap);
    $display("busy: inner siso %0d cycles, outer siso %0d cycles", in_busy_cycles, out_busy_cycles);
    check(overlap_cycles > 0, "two codewords in flight on different sisos");

    // record spacing after the first two records
    if (n_cw >= 4) begin
      real per_cw;
      per_cw = real'(handover[n_cw-1] - handover[1]) / real'(n_cw - 2);
      if (test_name == "throughput") begin
        $display(
            "throughput: %0.1f cycles per codeword at M 16, rate 1/2, 8 iterations (target %0d)",
            per_cw, TARGET_CYCLES);
        for (int r = 1; r < n_cw; r++) begin
          $display("  record %0d at cycle %0d, %0d after the previous", r, handover[r],
                   handover[r] - handover[r-1]);
        end
        check(per_cw <= real'(TARGET_CYCLES), $sformatf(
              "throughput target: %0.1f cycles per codeword, target %0d or fewer",
              per_cw,
              TARGET_CYCLES
              ));
      end else begin
        avg_first = int'(handover[5] - handover[1]) / 4;
        $display(
            "record spacing of the first M 16 codewords (mixed iterations, dma stalls): %0d cycles",
            avg_first);
      end
    end

    for (int c = 0; c < n_cw; c++) apz_m_free(cw_h[c]);
    summary();
    if (failed != 0 || passed == 0) $fatal(1, "test %s failed", test_name);
    $finish;
  end

endmodule
