module tb_inner;

  import apz_pkg::*;
  import apz_model_pkg::*;

  localparam int INNER_PASSES = 3;
  localparam int MAX_REPORT = 8;
  localparam int PASS_TIMEOUT = 12000;
  localparam int TOTAL_TIMEOUT = 2000000;
  localparam int CANCEL_DONE_LIMIT = 8;
  localparam int MAX_M_LOG2 = 7;
  localparam int CH_LIMIT = 4095;

  // cancel points in cycles after the start: negative counts back from the end, 0 is mid-pass
  localparam int CancelPoints[3] = '{1, 0, -25};

  logic clk = 1'b0;
  always #1 clk = ~clk;

  // design under test
  logic                    rst_n;
  logic                    start;
  slot_id_t                start_slot;
  chbuf_t                  start_buf;
  desc_t                   start_desc;
  logic                    start_first;
  logic                    cancel;
  logic                    busy;
  logic                    done;
  logic                    ch_rd_valid;
  chbuf_t                  ch_rd_buf;
  row_t                    ch_rd_row;
  sym_t     [ROW_SYMS-1:0] ch_rd_sym;
  logic                    il_rd_valid;
  slot_id_t                il_rd_slot;
  mode_e                   il_rd_mode;
  sym_idx_t [MAX_SEGS-1:0] il_rd_sym;
  llr_t     [IL_LANES-1:0] il_rd_llr;
  logic                    il_wr_valid;
  slot_id_t                il_wr_slot;
  mode_e                   il_wr_mode;
  sym_idx_t [MAX_SEGS-1:0] il_wr_sym;
  logic     [IL_LANES-1:0] il_wr_mask;
  llr_t     [IL_LANES-1:0] il_wr_llr;

  apz_inner_siso u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_start      (start),
      .i_start_slot (start_slot),
      .i_start_buf  (start_buf),
      .i_start_desc (start_desc),
      .i_start_first(start_first),
      .i_cancel     (cancel),
      .o_busy       (busy),
      .o_done       (done),
      .o_ch_rd_valid(ch_rd_valid),
      .o_ch_rd_buf  (ch_rd_buf),
      .o_ch_rd_row  (ch_rd_row),
      .i_ch_rd_sym  (ch_rd_sym),
      .o_il_rd_valid(il_rd_valid),
      .o_il_rd_slot (il_rd_slot),
      .o_il_rd_mode (il_rd_mode),
      .o_il_rd_sym  (il_rd_sym),
      .i_il_rd_llr  (il_rd_llr),
      .o_il_wr_valid(il_wr_valid),
      .o_il_wr_slot (il_wr_slot),
      .o_il_wr_mode (il_wr_mode),
      .o_il_wr_sym  (il_wr_sym),
      .o_il_wr_mask (il_wr_mask),
      .o_il_wr_llr  (il_wr_llr)
  );

  // geometry from the specification
  function automatic int symbols_of(input int m);
    return N_CODED / m;
  endfunction

  function automatic int segments_of(input int m);
    return (m <= 6) ? 64 / (1 << m) : 1;
  endfunction

  // channel store: compressed symbols of three buffers, rows of four
  sym_t chs_mem[N_CHBUF][ROWS*ROW_SYMS];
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

  always_comb begin
    for (int q = 0; q < ROW_SYMS; q++) begin
      if (chs_valid_q[CHS_RD_LAT-1]) begin
        ch_rd_sym[q] = chs_mem[chs_buf_q[CHS_RD_LAT-1]][4*int'(chs_row_q[CHS_RD_LAT-1])+q];
      end else begin
        ch_rd_sym[q] = sym_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
      end
    end
  end

  // extrinsic memory of two slots, inner order
  int ext_mem[N_SLOT][N_CODED];
  logic [ILV_RD_LAT-1:0] ilv_valid_q;
  slot_id_t ilv_slot_q[ILV_RD_LAT];
  mode_e ilv_mode_q[ILV_RD_LAT];
  sym_idx_t [MAX_SEGS-1:0] ilv_sym_q[ILV_RD_LAT];
  llr_t [IL_LANES-1:0] rd_data;

  always_ff @(posedge clk) begin
    ilv_valid_q   <= {ilv_valid_q[ILV_RD_LAT-2:0], il_rd_valid};
    ilv_slot_q[0] <= il_rd_slot;
    ilv_mode_q[0] <= il_rd_mode;
    ilv_sym_q[0]  <= il_rd_sym;
    for (int i = 1; i < ILV_RD_LAT; i++) begin
      ilv_slot_q[i] <= ilv_slot_q[i-1];
      ilv_mode_q[i] <= ilv_mode_q[i-1];
      ilv_sym_q[i]  <= ilv_sym_q[i-1];
    end
  end

  // unused lanes and idle cycles return noise, which the design must ignore
  always_comb begin
    for (int n = 0; n < IL_LANES; n++) begin
      int m;
      int segs;
      m = 4 + int'(ilv_mode_q[ILV_RD_LAT-1]);
      segs = segments_of(m);
      rd_data[n] = llr_t'($urandom());
      if (ilv_valid_q[ILV_RD_LAT-1] && n < segs * m) begin
        rd_data[n] = llr_t'(ext_mem[ilv_slot_q[ILV_RD_LAT-1]]
                            [m*int'(ilv_sym_q[ILV_RD_LAT-1][n/m])+n%m]);
      end
    end
  end

  assign il_rd_llr = rd_data;

  // checking state of the running pass
  int handle_now;
  int pass_now;
  int seed_now;
  int m_now;
  logic first_now;
  logic checking;
  byte written[N_CODED];
  byte read_cnt[N_CODED];
  int passed;
  int failed;
  int reports;
  int pass_errors;
  int cycle;
  int compared;
  int saturated;
  bit cancel_in_init;

  // slot metric cases of the loaded symbols: slots held by 2, 3 and 4 spans, held slots with a
  // pair, and slots whose channel metric is at its limit
  int held_count[N_APERTURE_MAX+1];
  int paired_held;
  int ch_limited;

  function automatic void fail(input string msg);
    pass_errors++;
    if (reports < MAX_REPORT) begin
      $display("MISMATCH seed %0d pass %0d M %0d: %s", seed_now, pass_now, 1 << m_now, msg);
      reports++;
    end
  endfunction

  always_ff @(posedge clk) begin
    if (rst_n && checking && il_rd_valid) begin
      if (first_now) fail("extrinsic memory read on a first pass");
      if (il_rd_slot != slot_id_t'(start_slot)) fail("read from the wrong slot");
      for (int t = 0; t < segments_of(m_now); t++) begin
        for (int i = 0; i < m_now; i++) begin
          int y;
          y = m_now * int'(il_rd_sym[t]) + i;
          if (y >= N_CODED) fail($sformatf("read past the codeword, y %0d", y));
          else begin
            if (written[y] != 0) fail($sformatf("y %0d read after its write", y));
            read_cnt[y]++;
          end
        end
      end
    end

    if (rst_n && checking && il_wr_valid) begin
      if (il_wr_slot != slot_id_t'(start_slot)) fail("write to the wrong slot");
      if (il_wr_mode != mode_e'(m_now - 4)) fail("write with the wrong mode");
      for (int n = 0; n < IL_LANES; n++) begin
        logic used;
        used = n < segments_of(m_now) * m_now;
        if (il_wr_mask[n] != used) fail($sformatf("write mask lane %0d is %0b", n, il_wr_mask[n]));
        if (used) begin
          int y;
          int expected;
          int got;
          y = m_now * int'(il_wr_sym[n/m_now]) + n % m_now;
          if (y >= N_CODED) fail($sformatf("write past the codeword, y %0d", y));
          else begin
            expected = apz_m_ext(handle_now, pass_now, y);
            got = int'(il_wr_llr[n]);
            if (got != expected) begin
              int k;
              k = y / m_now;
              fail($sformatf(
                   "y %0d (symbol %0d bit %0d) expected %0d got %0d, model alpha %0d beta %0d",
                   y,
                   k,
                   y % m_now,
                   expected,
                   got,
                   apz_m_dbg_inner_alpha(
                       handle_now, pass_now, k
                   ),
                   apz_m_dbg_inner_beta(
                       handle_now, pass_now, k + 1
                   )
                   ));
            end
            written[y]++;
            compared++;
            ext_mem[start_slot][y] <= got;
          end
        end
      end
    end
  end

  // cycle watchdog
  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > TOTAL_TIMEOUT) begin
      $display("FAIL watchdog: %0d cycles", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  // channel and job of one aperture
  typedef struct {
    int ks;
    int kb;
    int burst_ppm;
    int burst_slots;
    int dead_slots;
    int scale;
    int erase;
  } ap_plan_t;

  typedef ap_plan_t ap_plans_t[N_APERTURE_MAX];

  // the scale and erasure metric software would set for a channel
  function automatic ap_plan_t nominal_plan(input int ks, input int kb, input int burst_ppm,
                                            input int burst_slots, input int dead_slots);
    ap_plan_t plan;
    plan.ks = ks;
    plan.kb = kb;
    plan.burst_ppm = burst_ppm;
    plan.burst_slots = burst_slots;
    plan.dead_slots = dead_slots;
    plan.scale = apz_m_nominal_scale(ks, kb);
    plan.erase = apz_m_nominal_erase(ks);
    return plan;
  endfunction

  // codeword setup through the model, apertures outside the mask are not enabled
  function automatic int make_codeword(input int m, input int seed, input int rate23,
                                       input int mask, input ap_plans_t plans);
    int h;
    h = apz_m_new(m, rate23, int'(NZ_MAX), int'(LLR_W), int'(SM_W), int'(N_OUTER), int'(WIN_LEN));
    if (h < 0) $fatal(1, "apz_m_new refused M %0d", 1 << m);
    apz_m_data_random(h, seed);
    apz_m_encode(h);
    apz_m_ap_enable(h, mask);
    for (int a = 0; a < N_APERTURE_MAX; a++) begin
      if (mask[a]) begin
        apz_m_channel_ap(h, a, seed + 7 + 1000 * a, plans[a].ks, plans[a].kb, plans[a].burst_ppm,
                         plans[a].burst_slots, plans[a].dead_slots);
      end
      apz_m_set_job_ap(h, a, plans[a].scale, plans[a].erase);
    end
    apz_m_compress(h);
    apz_m_dec_init_ap(h);
    for (int p = 0; p < 2 * INNER_PASSES - 1; p++) void'(apz_m_dec_pass(h));
    return h;
  endfunction

  // compressed symbols from the model, with a census of the slot metric cases they reach
  task automatic load_channel(input int h, input int m, input int buffer);
    for (int k = 0; k < symbols_of(m); k++) begin
      sym_t sym;
      int   held  [1 << MAX_M_LOG2];
      int   paired[1 << MAX_M_LOG2];
      for (int j = 0; j < (1 << m); j++) begin
        held[j]   = 0;
        paired[j] = 0;
      end
      for (int n = 0; n < int'(NZ_MAX); n++) begin
        sym.pairs[n].slot   = slot_t'(apz_m_cs_pair_slot(h, k, n));
        sym.pairs[n].metric = pair_metric_t'(apz_m_cs_pair_metric(h, k, n));
        if (sym.pairs[n].metric != '0) paired[sym.pairs[n].slot] = 1;
      end
      for (int a = 0; a < N_APERTURE_MAX; a++) begin
        sym.spans[a].valid = apz_m_cs_span_valid_ap(h, k, a) != 0;
        sym.spans[a].first = slot_t'(apz_m_cs_span_first_ap(h, k, a));
        sym.spans[a].last  = slot_t'(apz_m_cs_span_last_ap(h, k, a));
        if (sym.spans[a].valid) begin
          for (int j = int'(sym.spans[a].first); j <= int'(sym.spans[a].last); j++) held[j]++;
        end
      end
      sym.overflow = apz_m_cs_overflow(h, k) != 0;
      chs_mem[buffer][k] = sym;

      for (int j = 0; j < (1 << m); j++) begin
        if (held[j] >= 2) held_count[held[j]]++;
        if (held[j] != 0 && paired[j] != 0) paired_held++;
        if (apz_m_ch_metric(h, k, j) == CH_LIMIT) ch_limited++;
      end
    end
  endtask

  // one inner pass, p odd, with the model's extrinsics of pass p - 1 as priors; a cancel or a
  // reset can be applied after a number of cycles, and a pass can start in the first cycle after
  // a reset
  task automatic run_pass(input int h, input int m, input int seed, input int p, input int slot,
                          input int buffer, input ap_plans_t plans, input int cancel_at,
                          input int reset_at, input bit from_reset, output int cycles);
    int waited;
    for (int y = 0; y < N_CODED; y++) begin
      ext_mem[slot][y] = (p == 1) ? int'($urandom_range(0, 2 * int'(LLR_MAX))) - int'(LLR_MAX) :
          apz_m_ext(h, p - 1, y);
      written[y] = 0;
      read_cnt[y] = 0;
    end
    handle_now = h;
    pass_now = p;
    seed_now = seed;
    m_now = m;
    first_now = p == 1;
    pass_errors = 0;

    if (!from_reset) @(negedge clk);
    rst_n = 1'b1;
    start = 1'b1;
    start_slot = slot_id_t'(slot);
    start_buf = chbuf_t'(buffer);
    start_first = p == 1;
    start_desc = desc_t'($bits(desc_t)'({$urandom(), $urandom(), $urandom(), $urandom()}));
    start_desc.mode = mode_e'(m - 4);
    for (int a = 0; a < N_APERTURE_MAX; a++) begin
      start_desc.scale[a] = scale_t'(plans[a].scale);
      start_desc.erase[a] = erase_t'(plans[a].erase);
    end
    checking = 1'b1;
    @(negedge clk);
    start  = 1'b0;
    if (cancel_in_init) cancel = 1'b1;

    waited = 0;
    while (!done) begin
      if (cancel_at > 0 && waited == cancel_at) cancel = 1'b1;
      if (reset_at > 0 && waited == reset_at) begin
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        checking = 1'b0;
        cycles   = waited;
        return;
      end
      @(negedge clk);
      waited++;
      if (cancel_in_init) cancel = 1'b0;
      if ((cancel_at > 0 || cancel_in_init) && waited > cancel_at + 1) begin
        if (ch_rd_valid || il_rd_valid || il_wr_valid) begin
          fail("request issued after the cancel");
        end
        if (waited > cancel_at + CANCEL_DONE_LIMIT) begin
          fail("no done within the cancel limit");
          break;
        end
      end
      if (waited > PASS_TIMEOUT) begin
        fail("pass timed out");
        break;
      end
    end
    cycles = waited;
    cancel = 1'b0;
    @(negedge clk);
    checking = 1'b0;
    if (busy) fail("busy after done");

    // every entry written exactly once, and read once before it unless first
    if (cancel_at == 0 && !cancel_in_init) begin
      for (int k = 1; k < symbols_of(m); k++) begin
        if (apz_m_dbg_inner_alpha(h, p, k) == int'(SM_MAX)) saturated++;
        if (apz_m_dbg_inner_beta(h, p, k) == int'(SM_MAX)) saturated++;
      end
      for (int y = 0; y < N_CODED; y++) begin
        if (written[y] != 1) begin
          fail($sformatf("y %0d written %0d times", y, written[y]));
        end
        if (p != 1 && read_cnt[y] != 1) begin
          fail($sformatf("y %0d read %0d times", y, read_cnt[y]));
        end
      end
    end
  endtask

  task automatic count_result(input string name);
    if (pass_errors == 0) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s: %0d errors", name, pass_errors);
    end
  endtask

  // two codewords on alternating slots, inner passes 1, 3 and 5 of each
  task automatic run_mode_ap(input int m, input int seed, input int rate23, input int mask,
                             input ap_plans_t plans, input int budget);
    int h[2];
    int cycles;
    int full;
    for (int c = 0; c < 2; c++) begin
      h[c] = make_codeword(m, seed + c, c == 1 ? rate23 : 0, mask, plans);
      load_channel(h[c], m, c + 1);
    end
    full = 0;
    for (int p = 1; p < 2 * INNER_PASSES; p += 2) begin
      for (int c = 0; c < 2; c++) begin
        run_pass(h[c], m, seed + c, p, c, c + 1, plans, 0, 0, 0, cycles);
        if (cycles > budget) fail($sformatf("pass took %0d cycles, budget %0d", cycles, budget));
        count_result($sformatf("M %0d seed %0d pass %0d", 1 << m, seed + c, p));
        $display("M %0d seed %0d pass %0d: %0d cycles, %0d errors", 1 << m, seed + c, p, cycles,
                 pass_errors);
        full = cycles;
      end
    end

    // cancels at the start, in mid-pass and during the last window, each followed by a fresh
    // first pass on the same slot
    foreach (CancelPoints[i]) begin
      int at;
      at = (CancelPoints[i] < 0) ? full + CancelPoints[i] : CancelPoints[i];
      if (CancelPoints[i] == 0) at = full / 2;
      run_pass(h[0], m, seed, 1, 0, 1, plans, at, 0, 0, cycles);
      count_result($sformatf("M %0d cancel at %0d", 1 << m, at));
    end
    run_pass(h[0], m, seed, 1, 0, 1, plans, 0, 0, 0, cycles);
    count_result($sformatf("M %0d first pass after cancel", 1 << m));

    // a reset in mid-pass, and a first pass starting in the first cycle after it
    run_pass(h[1], m, seed + 1, 1, 1, 2, plans, 0, full / 3, 0, cycles);
    count_result($sformatf("M %0d reset at %0d", 1 << m, full / 3));
    run_pass(h[1], m, seed + 1, 1, 1, 2, plans, 0, 0, 1, cycles);
    count_result($sformatf("M %0d first pass after reset", 1 << m));
    for (int c = 0; c < 2; c++) apz_m_free(h[c]);
  endtask

  // aperture 0 alone, the others not enabled and given jobs the design must ignore
  function automatic ap_plans_t single_plan(input int ks, input int kb, input int burst_ppm);
    ap_plans_t plans;
    plans[0] = nominal_plan(ks, kb, burst_ppm, 12, 0);
    for (int a = 1; a < N_APERTURE_MAX; a++) begin
      plans[a] = nominal_plan(ks, kb, 0, 0, 0);
      plans[a].scale = int'($urandom_range(0, 255));
      plans[a].erase = int'($urandom_range(0, CH_LIMIT));
    end
    return plans;
  endfunction

  task automatic run_mode(input int m, input int seed, input int rate23, input int ks, input int kb,
                          input int burst_ppm, input int budget);
    run_mode_ap(m, seed, rate23, 1, single_plan(ks, kb, burst_ppm), budget);
  endtask

  `include "tb_inner_cancel.svh"

  initial begin
    ap_plans_t plans;
    rst_n = 1'b0;
    start = 1'b0;
    cancel = 1'b0;
    checking = 1'b0;
    start_slot = '0;
    start_buf = '0;
    start_first = 1'b0;
    start_desc = '0;
    passed = 0;
    failed = 0;
    reports = 0;
    cycle = 0;
    compared = 0;
    saturated = 0;
    held_count = '{default: 0};
    paired_held = 0;
    ch_limited = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    cancel_in_init = 1'b0;

    // cancel while a pass initialises, at every order
    if ($test$plusargs("cancel_init")) begin
      for (int m = 4; m <= 7; m++) run_init_cancel(m, 700 + m, m % 2);
      $display("%0d extrinsics compared", compared);
      $display("%0d passed, %0d failed", passed, failed);
      if (failed != 0 || passed == 0) $fatal(1, "inner siso cancel test failed");
      $finish;
      wait (1'b0);
    end

    // budgets: one pass of the segment length, one window and the pipelines
    run_mode(4, 101, 0, 3000, 100, 0, 1050);
    run_mode(4, 201, 1, 2000, 250, 3000, 1050);
    run_mode(5, 301, 1, 3000, 150, 2000, 1600);
    run_mode(6, 401, 1, 3000, 150, 2000, 2600);
    run_mode(7, 501, 1, 4000, 150, 2000, 4500);

    // a bright channel drives the metrics of the widest build to their limits
    run_mode(4, 601, 0, 8000, 50, 0, 1050);

    // four apertures with dead time and bursts of their own, so that up to four spans overlap
    plans[0] = nominal_plan(3000, 100, 20000, 6, 2);
    plans[1] = nominal_plan(1500, 200, 30000, 9, 0);
    plans[2] = nominal_plan(800, 50, 25000, 5, 3);
    plans[3] = nominal_plan(2500, 300, 40000, 12, 1);
    run_mode_ap(4, 701, 1, 4'b1111, plans, 1050);

    // three apertures with large erasure metrics, which saturate the channel metric
    plans[0] = nominal_plan(3000, 150, 30000, 40, 4);
    plans[1] = nominal_plan(2000, 150, 30000, 24, 2);
    plans[2] = nominal_plan(4000, 300, 20000, 30, 6);
    plans[3] = nominal_plan(3000, 150, 0, 0, 0);
    plans[0].erase = 1800;
    plans[1].erase = 1400;
    plans[2].erase = 1100;
    plans[3].erase = CH_LIMIT;
    plans[1].scale = 255;
    run_mode_ap(6, 801, 1, 4'b0111, plans, 2600);

    // apertures 1 and 3 alone at M = 128, and 0 and 1 at M = 32
    plans[0] = nominal_plan(4000, 150, 0, 0, 0);
    plans[1] = nominal_plan(2000, 100, 15000, 20, 3);
    plans[2] = nominal_plan(4000, 150, 0, 0, 0);
    plans[3] = nominal_plan(3000, 250, 25000, 48, 1);
    plans[0].erase = 999;
    plans[2].erase = 777;
    run_mode_ap(7, 901, 0, 4'b1010, plans, 4500);
    plans[0] = nominal_plan(3500, 150, 10000, 16, 2);
    plans[1] = nominal_plan(1200, 80, 30000, 8, 1);
    plans[3].erase = 555;
    run_mode_ap(5, 1001, 1, 4'b0011, plans, 1600);

    $display("%0d extrinsics compared, %0d metrics at the positive limit", compared, saturated);
    if (saturated == 0) begin
      $display("FAIL no metric reached its limit, the saturation is not exercised");
      failed++;
    end

    // every slot metric case was reached
    $display("slots held by 2, 3 and 4 spans: %0d, %0d, %0d", held_count[2], held_count[3],
             held_count[4]);
    $display("held slots with a pair: %0d, channel metrics at %0d: %0d", paired_held, CH_LIMIT,
             ch_limited);
    for (int n = 2; n <= N_APERTURE_MAX; n++) begin
      if (held_count[n] == 0) begin
        $display("FAIL no slot held by %0d spans", n);
        failed++;
      end
    end
    if (paired_held == 0 || ch_limited == 0) begin
      $display("FAIL no held slot with a pair, or no channel metric at its limit");
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "inner siso test failed");
    $finish;
  end

endmodule
