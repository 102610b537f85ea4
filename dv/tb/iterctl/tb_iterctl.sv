module tb_iterctl;
  timeunit 1ns; timeprecision 1ps;

  import apz_pkg::*;

  localparam int unsigned CYCLE_LIMIT = 600_000;
  localparam int unsigned MAX_CW = 64;
  localparam int unsigned MAX_T = T_RATE23;

  int passed;
  int failed;
  int cyc;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 40) $display("FAIL cycle %0d: %s", cyc, what);
    end
  endtask

  // dut
  logic                        clk;
  logic                        rst_n;
  logic                        rdy_valid;
  logic                        rdy_ready;
  chbuf_t                      rdy_buf;
  desc_t                       rdy_desc;
  logic       [ OVF_CNT_W-1:0] rdy_ovf_count;
  logic                        rdy_sync_lost;
  logic                        rel_valid;
  chbuf_t                      rel_buf;
  logic                        ch_ecc_sec;
  logic                        ch_ecc_ded;
  chbuf_t                      ch_ecc_buf;
  logic                        il_ecc_sec;
  logic                        il_ecc_ded;
  slot_id_t                    il_ecc_slot;
  logic                        in_start;
  slot_id_t                    in_slot;
  chbuf_t                      in_buf;
  desc_t                       in_desc;
  logic                        in_first;
  logic                        in_cancel;
  logic                        in_busy;
  logic                        in_done;
  logic                        out_start;
  slot_id_t                    out_slot;
  decbuf_t                     out_dec;
  desc_t                       out_desc;
  logic                        out_first;
  logic                        out_cancel;
  logic                        out_busy;
  logic                        out_done;
  logic                        dec_valid;
  decbuf_t                     dec_buf;
  step_t                       dec_step;
  logic       [   N_OUTER-1:0] dec_bits;
  logic       [   N_OUTER-1:0] dec_use;
  logic                        cmp_valid;
  logic                        cmp_ready;
  cw_result_t                  cmp;
  logic                        dec_rd_valid;
  decbuf_t                     dec_rd_buf;
  logic       [DEC_ADDR_W-1:0] dec_rd_word;
  logic       [DEC_WORD_W-1:0] dec_rd_data;
  logic                        dec_free_valid;
  decbuf_t                     dec_free_buf;
  logic                        accept;
  job_t                        accept_job;
  logic                        abort;
  job_t                        abort_job;
  logic       [          31:0] wdog_cycles;
  logic                        wdog_stuck;
  logic                        idle;

  apz_iterctl u_dut (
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
      .i_ch_ecc_sec    (ch_ecc_sec),
      .i_ch_ecc_ded    (ch_ecc_ded),
      .i_ch_ecc_buf    (ch_ecc_buf),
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
      .i_accept        (accept),
      .i_accept_job    (accept_job),
      .i_abort         (abort),
      .i_abort_job     (abort_job),
      .i_wdog_cycles   (wdog_cycles),
      .o_wdog_stuck    (wdog_stuck),
      .o_idle          (idle)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // crc of bits u_0 .. u_(T-3), zero for a good frame
  function automatic logic [31:0] crc_bits(input bit bits[MAX_T], input int count);
    logic [31:0] r;
    r = CRC_INIT;
    for (int i = 0; i < count; i++) begin
      if (r[31] ^ bits[i]) r = {r[30:0], 1'b0} ^ CRC_POLY;
      else r = {r[30:0], 1'b0};
    end
    return r;
  endfunction

  // codewords as the testbench plans and observes them
  typedef struct {
    desc_t desc;
    logic [OVF_CNT_W-1:0] ovf;
    bit sync_lost;
    int pass_from;  // first outer pass whose decisions pass the crc, 0 never
    int ded_ch_inner;  // inner pass hit by a channel-store double error
    int ded_il_outer;  // outer pass hit by an extrinsic-memory double error
    int sec_outer;  // outer pass with a corrected error
    bit expect_wdog;
    bit expect_abort;
    bit hold;  // kept filling until cleared
    // observed
    bit committed;
    int ready_at;
    bit accepted;
    int chbuf;
    bit released;
    int slot;
    int dec;
    int inner_started;
    int outer_started;
    int outer_done;
    bit last_outer_cancelled;
    bit ded_seen;
    bit sec_seen;
    bit finished;
    bit recorded;
    bit lost;
    bit last_dec[MAX_T];
  } cw_t;

  cw_t cws[MAX_CW];
  int n_cw;
  int offer_next;
  int commit_next;
  int accept_order[$];
  int records;
  bit frame_bits[MAX_CW][MAX_T];

  function automatic int steps_of(input rate_e rate);
    return (rate == RATE_2_3) ? T_RATE23 : T_RATE12;
  endfunction

  // the decisions of outer pass p: the frame, damaged before the pass that first passes
  function automatic void pass_bits(input int c, input int p, output bit bits[MAX_T]);
    int t_len;
    t_len = steps_of(cws[c].desc.rate);
    for (int t = 0; t < MAX_T; t++) bits[t] = (t < t_len) ? frame_bits[c][t] : 1'b0;
    if (cws[c].pass_from == 0 || p < cws[c].pass_from) begin
      for (int k = 0; k < 1 + p % 3; k++) begin
        int t;
        t = (c * 977 + p * 131 + k * 2011) % (t_len - 2);
        bits[t] = !bits[t];
      end
    end
  endfunction

  task automatic plan_cw(input int job, input rate_e rate, input int limit, input bit early,
                         input int pass_from);
    int c;
    int t_len;
    int data_bits;
    logic [31:0] r;
    bit tmp[MAX_T];
    c = n_cw;
    n_cw++;
    cws[c] = '{default: 0};
    cws[c].desc.seq = seq_t'(c);
    cws[c].desc.job = job_t'(job);
    cws[c].desc.mode = mode_e'($urandom_range(0, 3));
    cws[c].desc.rate = rate;
    cws[c].desc.iter_limit = iter_t'(limit);
    cws[c].desc.early_stop = early;
    cws[c].desc.scale = scale_t'($urandom);
    cws[c].desc.erase = erase_t'($urandom);
    cws[c].pass_from = pass_from;
    cws[c].slot = -1;
    cws[c].dec = -1;
    cws[c].chbuf = -1;
    t_len = steps_of(rate);
    data_bits = t_len - TAIL_BITS - CRC_BITS - FILL_BITS;
    for (int t = 0; t < MAX_T; t++) tmp[t] = 1'b0;
    for (int t = 0; t < data_bits; t++) tmp[t] = $urandom_range(0, 1) != 0;
    r = crc_bits(tmp, data_bits + FILL_BITS);
    for (int i = 0; i < 32; i++) tmp[data_bits+FILL_BITS+i] = r[31-i];
    for (int t = 0; t < MAX_T; t++) frame_bits[c][t] = tmp[t];
  endtask

  // expected stop of a codeword without errors
  function automatic int expected_iters(input int c);
    int limit;
    limit = int'(cws[c].desc.iter_limit);
    if (cws[c].desc.early_stop && cws[c].pass_from > 0 && cws[c].pass_from <= limit)
      return cws[c].pass_from;
    return limit;
  endfunction

  // front end and channel store: a codeword is accepted when it starts filling one of three
  // buffers, and the ready codewords are offered in order
  bit   [N_CHBUF-1:0] chbuf_used;
  int                 offered;

  // abort requests, driven by the models so that their order against acceptance is exact
  bit                 abort_req;
  bit                 abort_req_on_accept;
  job_t               abort_req_job;
  bit                 abort_sent;

  // a stop request placed against the done of one outer pass, hook_at cycles before it
  int                 hook_cw = -1;
  int                 hook_pass;
  int                 hook_at;
  bit                 hook_wdog;
  job_t               hook_job;
  int                 hook_delay;
  bit                 hook_busy_low;

  // inner siso model
  int                 in_cw;
  int                 in_left;
  int                 in_cancel_left;
  int                 in_inject_at;
  bit                 in_cancelled;
  bit                 in_active;
  bit                 in_busy_tail;

  // outer siso model
  int                 out_cw;
  int                 out_w;
  int                 out_j;
  int                 out_nwin;
  int                 out_l;
  bit                 out_emitting;
  int                 out_tail;
  int                 out_inject_at;
  int                 out_count;
  bit                 out_cancelled;
  bit                 out_active;
  bit                 out_bits            [MAX_T];
  bit                 out_busy_tail;

  // dma model
  bit                 dma_busy;
  int                 dma_cw;
  int                 dma_word;
  int                 dma_words;
  int                 dma_free_wait;
  int                 dma_rd_pipe         [    $];
  int                 dma_buf;

  // statistics
  int                 overlap_cycles;
  int                 early_one;
  int                 lost;
  bit                 out_deaf;
  bit                 in_deaf;

  // decision word as the dma sees it, from the expected bits
  function automatic logic [DEC_WORD_W-1:0] expected_word(input int c, input int w);
    logic [DEC_WORD_W-1:0] v;
    v = '0;
    for (int s = 0; s < DEC_WORD_W; s++) begin
      int t;
      t = w * DEC_WORD_W + s;
      if (t < MAX_T) v[8*(s/8)+7-(s%8)] = cws[c].last_dec[t];
    end
    return v;
  endfunction

  task automatic check_record();
    int c;
    bit exp_crc;
    bit exp_good;
    bit exp_has_data;
    int exp_iters;
    c = int'(cmp.desc.seq);
    check(accept_order.size() > 0 && accept_order[0] == c, $sformatf(
          "record %0d out of acceptance order", c));
    if (accept_order.size() > 0) void'(accept_order.pop_front());
    if (c >= n_cw) return;
    check(!cws[c].recorded, $sformatf("record %0d twice", c));
    cws[c].recorded = 1'b1;
    records++;
    exp_iters = cws[c].outer_done;
    exp_has_data = exp_iters > 0 && !cws[c].last_outer_cancelled;
    exp_crc = exp_iters > 0 && (crc_bits(cws[c].last_dec, steps_of(cws[c].desc.rate) - 2) == 0);
    exp_good = exp_crc && cws[c].ovf == 0 && !cws[c].ded_seen && !cws[c].expect_abort &&
        !cws[c].expect_wdog && !cws[c].sync_lost;
    check(cmp.desc == cws[c].desc, $sformatf("record %0d descriptor", c));
    check(int'(cmp.iters) == exp_iters, $sformatf(
          "record %0d iterations %0d expected %0d", c, cmp.iters, exp_iters));
    check(cmp.crc_ok == exp_crc, $sformatf("record %0d crc %0d expected %0d", c, cmp.crc_ok, exp_crc
          ));
    check(cmp.good == exp_good, $sformatf("record %0d good %0d expected %0d", c, cmp.good, exp_good
          ));
    check(cmp.ovf_count == cws[c].ovf, $sformatf("record %0d overflow count", c));
    check(cmp.ecc_ded == cws[c].ded_seen, $sformatf("record %0d double-bit flag", c));
    check(cmp.ecc_sec == cws[c].sec_seen, $sformatf("record %0d single-bit flag", c));
    check(cmp.aborted == cws[c].expect_abort, $sformatf("record %0d abort flag %0d", c, cmp.aborted
          ));
    check(cmp.watchdog == cws[c].expect_wdog, $sformatf(
          "record %0d watchdog flag %0d", c, cmp.watchdog));
    check(cmp.sync_lost == cws[c].sync_lost, $sformatf("record %0d sync-lost flag", c));
    check(cmp.has_data == exp_has_data, $sformatf(
          "record %0d has_data %0d expected %0d", c, cmp.has_data, exp_has_data));
    if (exp_has_data) check(int'(cmp.decbuf) == cws[c].dec, $sformatf("record %0d buffer", c));
    if (!cws[c].ded_seen && !cws[c].expect_abort && !cws[c].expect_wdog && !cws[c].sync_lost)
      check(exp_iters == expected_iters(c), $sformatf(
            "record %0d stopped after %0d, rule says %0d", c, exp_iters, expected_iters(c)));
    if (cws[c].expect_wdog)
      check(exp_iters < int'(cws[c].desc.iter_limit), $sformatf(
            "record %0d watchdog did not cut the decode", c));
    if (exp_iters == 1 && cws[c].desc.early_stop && exp_crc) early_one++;
    if (cmp.has_data) begin
      dma_busy  = 1'b1;
      dma_cw    = c;
      dma_buf   = int'(cmp.decbuf);
      dma_word  = 0;
      dma_words = (int'(rate_data_bytes(cws[c].desc.rate)) + 15) / 16;
      dma_free_wait = $urandom_range(0, 40);
    end
  endtask

  // one cycle of every model: sample before the edge, drive after it
  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > CYCLE_LIMIT) begin
      $display("FAIL cycle watchdog");
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tb_iterctl: cycle limit");
    end
    if (rst_n) model_cycle();
  end

  task automatic model_cycle();
    // acceptance
    if (rdy_valid && rdy_ready) begin
      int c;
      c = offered;
      cws[c].accepted = 1'b1;
      accept_order.push_back(c);
      offer_next++;
      rdy_valid <= 1'b0;
    end

    // releases
    if (rel_valid) begin
      int owner;
      owner = -1;
      for (int c = 0; c < n_cw; c++) begin
        if (cws[c].accepted && !cws[c].released && !cws[c].sync_lost && cws[c].chbuf == int'(rel_buf))
          owner = c;
      end
      check(owner >= 0, $sformatf("release of buffer %0d that no codeword holds", rel_buf));
      check(!(in_active && in_cw == owner) && !(out_active && out_cw == owner), $sformatf(
            "buffer %0d released during a pass of its codeword", rel_buf));
      if (owner >= 0) begin
        cws[owner].released = 1'b1;
        cws[owner].finished = 1'b1;
      end
      chbuf_used[rel_buf] = 1'b0;
    end

    // offer the oldest codeword once it is filled
    if (!rdy_valid || (rdy_valid && rdy_ready)) begin
      if (offer_next < commit_next && !cws[offer_next].hold && cyc >= cws[offer_next].ready_at) begin
        offered = offer_next;
        rdy_valid     <= 1'b1;
        rdy_buf       <= chbuf_t'(cws[offered].chbuf);
        rdy_desc      <= cws[offered].desc;
        rdy_ovf_count <= cws[offered].ovf;
        rdy_sync_lost <= cws[offered].sync_lost;
      end
    end

    // acceptance of the next planned codeword into a free buffer
    accept <= 1'b0;
    if (commit_next < n_cw && chbuf_used != '1 && $urandom_range(0, 3) == 0) begin
      int b;
      int c;
      b = 0;
      while (chbuf_used[b]) b++;
      c = commit_next;

      // a codeword that lost sync gave its buffer back at the hit, so the next codeword can fill
      // the buffer that its offer still names
      if (!cws[c].sync_lost) chbuf_used[b] = 1'b1;
      commit_next++;
      cws[c].chbuf     = b;
      cws[c].committed = 1'b1;
      cws[c].ready_at  = cyc + $urandom_range(1, 40);
      accept     <= 1'b1;
      accept_job <= cws[c].desc.job;
      // an abort held for an acceptance goes out in the same cycle
      if (abort_req) abort_req_on_accept = 1'b0;
    end

    // one-cycle aborts
    if (abort_sent) begin
      abort <= 1'b0;
      abort_sent = 1'b0;
    end
    if (abort_req && !abort_req_on_accept) begin
      abort     <= 1'b1;
      abort_job <= abort_req_job;
      abort_req  = 1'b0;
      abort_sent = 1'b1;
    end

    ch_ecc_sec <= 1'b0;
    ch_ecc_ded <= 1'b0;
    il_ecc_sec <= 1'b0;
    il_ecc_ded <= 1'b0;

    inner_cycle();
    outer_cycle();
    if (in_active && out_active && in_cw != out_cw) overlap_cycles++;
    dma_cycle();
  endtask

  task automatic inner_cycle();
    in_done <= 1'b0;
    if (in_busy_tail) begin
      in_busy <= 1'b0;
      in_busy_tail = 1'b0;
    end
    if (in_start) begin
      int c;
      c = int'(in_desc.seq);
      check(!in_active, "inner start while a pass runs");
      check(c < n_cw && cws[c].accepted && !cws[c].finished, $sformatf("inner start of %0d", c));
      check(int'(in_buf) == cws[c].chbuf, $sformatf("inner pass of %0d on a foreign buffer", c));
      check(in_first == (cws[c].inner_started == 0), $sformatf("inner first flag of %0d", c));
      check(cws[c].inner_started == cws[c].outer_done, $sformatf("inner pass of %0d out of turn", c
            ));
      if (cws[c].slot < 0) cws[c].slot = int'(in_slot);
      check(int'(in_slot) == cws[c].slot, $sformatf("inner pass of %0d on another slot", c));
      check(!(out_active && cws[out_cw].slot == int'(in_slot)), "inner start on a busy slot");
      cws[c].inner_started++;
      in_cw          = c;
      in_active      = 1'b1;
      in_cancelled   = 1'b0;
      in_left        = $urandom_range(80, 300);
      in_inject_at   = (cws[c].ded_ch_inner == cws[c].inner_started) ? in_left / 2 : -1;
      in_cancel_left = -1;
      in_busy <= 1'b1;
      return;
    end
    if (!in_active) return;
    if (in_cancel && !in_cancelled) begin
      in_cancelled   = 1'b1;
      in_cancel_left = in_deaf ? -1 : $urandom_range(3, 30);
      if (in_deaf) in_left = -1;
    end
    if (in_left == in_inject_at) begin
      ch_ecc_ded <= 1'b1;
      ch_ecc_buf <= chbuf_t'(cws[in_cw].chbuf);
      cws[in_cw].ded_seen = 1'b1;
    end
    if (in_cancel_left > 0) in_cancel_left--;
    if (in_left > 0) in_left--;
    if (in_cancel_left == 0 || in_left == 0) begin
      in_done <= 1'b1;
      in_active = 1'b0;
      if ($urandom_range(0, 1) == 0) in_busy <= 1'b0;
      else in_busy_tail = 1'b1;
    end
  endtask

  // an abort pulse, or a watchdog limit of one cycle that expires every bound codeword at once
  task automatic hook_fire();
    if (hook_wdog) begin
      wdog_cycles <= 32'd1;
    end else begin
      abort     <= 1'b1;
      abort_job <= hook_job;
      abort_sent = 1'b1;
    end
    hook_cw = -1;
  endtask

  task automatic outer_cycle();
    dec_valid <= 1'b0;
    out_done  <= 1'b0;
    if (hook_delay > 0) begin
      hook_delay--;
      if (hook_delay == 0) hook_fire();
    end
    if (out_busy_tail) begin
      out_busy <= 1'b0;
      out_busy_tail = 1'b0;
    end
    if (out_start) begin
      int c;
      c = int'(out_desc.seq);
      check(!out_active, "outer start while a pass runs");
      check(c < n_cw && cws[c].accepted && !cws[c].finished, $sformatf("outer start of %0d", c));
      check(out_first == (cws[c].outer_started == 0), $sformatf("outer first flag of %0d", c));
      check(cws[c].inner_started == cws[c].outer_done + 1, $sformatf(
            "outer pass of %0d out of turn", c));
      check(int'(out_slot) == cws[c].slot, $sformatf("outer pass of %0d on another slot", c));
      check(!(in_active && cws[in_cw].slot == int'(out_slot)), "outer start on a busy slot");
      if (cws[c].dec < 0) cws[c].dec = int'(out_dec);
      check(int'(out_dec) == cws[c].dec, $sformatf("outer pass of %0d on another buffer", c));
      cws[c].outer_started++;
      pass_bits(c, cws[c].outer_started, out_bits);
      out_cw        = c;
      out_active    = 1'b1;
      out_cancelled = 1'b0;
      out_l         = (steps_of(cws[c].desc.rate) + N_OUTER - 1) / N_OUTER;
      out_nwin      = (out_l + WIN_LEN - 1) / WIN_LEN;
      out_w         = 0;
      out_j         = WIN_LEN - 1;
      out_emitting  = 1'b1;
      out_tail      = -1;
      out_count     = 0;
      out_inject_at = -1;
      if (cws[c].ded_il_outer == cws[c].outer_started || cws[c].sec_outer == cws[c].outer_started)
        out_inject_at = $urandom_range(100, 600);
      out_busy <= 1'b1;
      return;
    end
    if (!out_active) return;
    if (out_cancel && !out_cancelled) begin
      out_cancelled = 1'b1;
      out_emitting  = 1'b0;
      out_tail      = out_deaf ? -1 : $urandom_range(3, 30);
    end
    if (out_count == out_inject_at) begin
      int c;
      c = out_cw;
      il_ecc_slot <= slot_id_t'(cws[c].slot);
      if (cws[c].ded_il_outer == cws[c].outer_started) begin
        il_ecc_ded <= 1'b1;
        cws[c].ded_seen = 1'b1;
      end else begin
        il_ecc_sec <= 1'b1;
        cws[c].sec_seen = 1'b1;
      end
    end
    out_count++;

    // decisions in beta order of the windows
    if (out_emitting && $urandom_range(0, 9) != 0) begin
      int t_len;
      t_len = steps_of(cws[out_cw].desc.rate);
      dec_valid <= 1'b1;
      dec_buf   <= decbuf_t'(cws[out_cw].dec);
      dec_step  <= step_t'(out_j);
      for (int e = 0; e < N_OUTER; e++) begin
        int t;
        t = out_l * e + out_j;
        dec_use[e]  <= t < t_len;
        dec_bits[e] <= (t < t_len) ? out_bits[t] : 1'($urandom);
      end
      if (out_j == out_w * WIN_LEN) begin
        out_w++;
        out_j = (out_w + 1) * WIN_LEN - 1;
        if (out_j >= out_l) out_j = out_l - 1;
        if (out_w == out_nwin) begin
          out_emitting = 1'b0;
          out_tail     = $urandom_range(1, 8);
          if (out_cw == hook_cw && out_tail <= hook_at) out_tail = hook_at + 1;
        end
      end else begin
        out_j--;
      end
    end else if (out_tail > 0) begin
      out_tail--;
      if (out_cw == hook_cw && cws[out_cw].outer_started == hook_pass && !out_cancelled) begin
        if (out_tail == hook_at) begin
          hook_fire();
        end else if (out_tail == 0 && hook_at < 0) begin
          hook_delay = -hook_at;
          hook_cw = -1;
        end
      end
      if (out_tail == 0) begin
        int c;
        c = out_cw;
        out_done <= 1'b1;
        out_active = 1'b0;
        // the outer siso is idle in the cycle of its done
        if ($urandom_range(0, 1) == 0 || hook_busy_low) out_busy <= 1'b0;
        else out_busy_tail = 1'b1;
        cws[c].last_outer_cancelled = out_cancelled;
        if (!out_cancelled) begin
          cws[c].outer_done++;
          cws[c].last_dec = out_bits;
          if (cws[c].outer_done >= int'(cws[c].desc.iter_limit) ||
              (cws[c].desc.early_stop && crc_bits(
                  out_bits, steps_of(cws[c].desc.rate) - 2
              ) == 0))
            cws[c].finished = 1'b1;
        end
      end
    end
  endtask

  task automatic dma_cycle();
    cmp_ready      <= 1'b0;
    dec_rd_valid   <= 1'b0;
    dec_free_valid <= 1'b0;

    // read data returns two cycles after the request
    if (dma_rd_pipe.size() > 0 && dma_rd_pipe[0] / 256 == cyc) begin
      int                    w;
      logic [DEC_WORD_W-1:0] user_mask;
      w = dma_rd_pipe[0] % 256;
      void'(dma_rd_pipe.pop_front());
      for (int b = 0; b < DEC_WORD_W / 8; b++)
      user_mask[8*b+:8] = {8{16 * w + b < int'(rate_data_bytes(cws[dma_cw].desc.rate))}};
      check((dec_rd_data & user_mask) == (expected_word(dma_cw, w) & user_mask), $sformatf(
            "decision word %0d of %0d", w, dma_cw));
    end

    if (cmp_valid && cmp_ready) check_record();

    if (dma_busy) begin
      if (dma_word < dma_words) begin
        if ($urandom_range(0, 3) != 0) begin
          dec_rd_valid <= 1'b1;
          dec_rd_buf   <= decbuf_t'(dma_buf);
          dec_rd_word  <= DEC_ADDR_W'(dma_word);
          dma_rd_pipe.push_back((cyc + 1 + DEC_RD_LAT) * 256 + dma_word);
          dma_word++;
        end
      end else if (dma_rd_pipe.size() == 0) begin
        if (dma_free_wait > 0) dma_free_wait--;
        else begin
          dec_free_valid <= 1'b1;
          dec_free_buf   <= decbuf_t'(dma_buf);
          dma_busy = 1'b0;
        end
      end
    end else if (!(cmp_valid && cmp_ready)) begin
      cmp_ready <= $urandom_range(0, 2) == 0;
    end
  endtask

  // models drop everything at a reset
  task automatic reset_models();
    rst_n <= 1'b0;
    @(posedge clk);
    in_active = 1'b0;
    out_active = 1'b0;
    in_busy_tail = 1'b0;
    out_busy_tail = 1'b0;
    dma_busy = 1'b0;
    dma_rd_pipe.delete();
    accept_order.delete();
    chbuf_used = '0;
    abort_req = 1'b0;
    abort_req_on_accept = 1'b0;
    abort_sent = 1'b0;
    accept <= 1'b0;
    abort <= 1'b0;
    in_busy <= 1'b0;
    out_busy <= 1'b0;
    in_done <= 1'b0;
    out_done <= 1'b0;
    dec_valid <= 1'b0;
    rdy_valid <= 1'b0;
    cmp_ready <= 1'b0;
    dec_rd_valid <= 1'b0;
    dec_free_valid <= 1'b0;
  endtask

  // one abort pulse, in the cycle of the next acceptance when on_accept is set
  task automatic abort_request(input int job, input bit on_accept);
    abort_req_job = job_t'(job);
    abort_req_on_accept = on_accept;
    abort_req = 1'b1;
  endtask

  task automatic abort_wait();
    while (abort_req || abort_sent) @(posedge clk);
  endtask

  task automatic abort_pulse(input int job);
    abort_request(job, 1'b0);
    abort_wait();
  endtask

  task automatic wait_committed(input int c);
    while (!cws[c].committed) @(posedge clk);
  endtask

  task automatic release_holds(input int first);
    for (int c = first; c < n_cw; c++) cws[c].hold = 1'b0;
  endtask

  task automatic plan_held(input int job, input rate_e rate, input int limit, input bit early,
                           input int pass_from, input bit aborted);
    plan_cw(job, rate, limit, early, pass_from);
    cws[n_cw-1].hold = 1'b1;
    cws[n_cw-1].expect_abort = aborted;
  endtask

  task automatic wait_records(input int count, input string phase);
    int start;
    start = cyc;
    while (records + lost < count && cyc < start + 400_000) @(posedge clk);
    check(records + lost == count, $sformatf("%s: %0d of %0d records", phase, records, count));
    repeat (60) @(posedge clk);
    check(idle, $sformatf("%s: controller idle afterwards", phase));
  endtask

  `include "tb_iterctl_edges.svh"

  initial begin
    int seed;
    int first;
    passed = 0;
    failed = 0;
    cyc = 0;
    n_cw = 0;
    offer_next = 0;
    commit_next = 0;
    abort_req = 1'b0;
    abort_req_on_accept = 1'b0;
    abort_sent = 1'b0;
    records = 0;
    overlap_cycles = 0;
    early_one = 0;
    lost = 0;
    out_deaf = 1'b0;
    in_deaf = 1'b0;
    chbuf_used = '0;
    in_active = 1'b0;
    out_active = 1'b0;
    in_busy_tail = 1'b0;
    out_busy_tail = 1'b0;
    dma_busy = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    rst_n = 1'b0;
    rdy_valid = 1'b0;
    rdy_buf = '0;
    rdy_desc = '0;
    rdy_ovf_count = '0;
    rdy_sync_lost = 1'b0;
    ch_ecc_sec = 1'b0;
    ch_ecc_ded = 1'b0;
    ch_ecc_buf = '0;
    il_ecc_sec = 1'b0;
    il_ecc_ded = 1'b0;
    il_ecc_slot = '0;
    in_busy = 1'b0;
    in_done = 1'b0;
    out_busy = 1'b0;
    out_done = 1'b0;
    dec_valid = 1'b0;
    dec_buf = '0;
    dec_step = '0;
    dec_bits = '0;
    dec_use = '0;
    cmp_ready = 1'b0;
    dec_rd_valid = 1'b0;
    dec_rd_buf = '0;
    dec_rd_word = '0;
    dec_free_valid = 1'b0;
    dec_free_buf = '0;
    accept = 1'b0;
    accept_job = '0;
    abort = 1'b0;
    abort_job = '0;
    wdog_cycles = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // stops that meet the check of a pass, and stuck sisos
    if ($test$plusargs("edges")) begin
      test_edges();
      $display("%0d codewords", n_cw);
      $display("%0d passed, %0d failed", passed, failed);
      if (failed != 0 || passed == 0) $fatal(1, "tb_iterctl: failures");
      $finish;
      wait (1'b0);
    end

    // normal decoding: limits, early stop at iteration 1, overflow and sync-lost codewords
    plan_cw(1, RATE_1_2, 4, 1'b1, 1);
    plan_cw(1, RATE_2_3, 3, 1'b0, 0);
    plan_cw(1, RATE_1_2, 6, 1'b1, 3);
    plan_cw(1, RATE_2_3, 2, 1'b1, 0);
    cws[n_cw-1].ovf = 12'd3;
    plan_cw(1, RATE_1_2, 1, 1'b1, 1);
    plan_cw(1, RATE_1_2, 5, 1'b0, 2);
    cws[n_cw-1].sync_lost = 1'b1;
    plan_cw(1, RATE_2_3, 16, 1'b1, 2);
    plan_cw(1, RATE_1_2, 3, 1'b1, 4);
    plan_cw(1, RATE_2_3, 1, 1'b0, 0);
    plan_cw(1, RATE_1_2, 2, 1'b1, 0);
    cws[n_cw-1].sync_lost = 1'b1;
    plan_cw(1, RATE_2_3, 4, 1'b1, 1);
    plan_cw(1, RATE_1_2, 3, 1'b0, 1);
    wait_records(n_cw, "normal");
    check(overlap_cycles > 1000, $sformatf("two codewords in flight for %0d cycles", overlap_cycles
          ));
    check(early_one >= 2, "early stop at iteration 1 seen");

    // double-bit errors mid-pass and a corrected error
    first = n_cw;
    plan_cw(1, RATE_1_2, 5, 1'b1, 0);
    cws[n_cw-1].ded_ch_inner = 2;
    plan_cw(1, RATE_2_3, 5, 1'b0, 0);
    cws[n_cw-1].ded_il_outer = 1;
    plan_cw(1, RATE_1_2, 3, 1'b1, 2);
    cws[n_cw-1].sec_outer = 1;
    plan_cw(1, RATE_1_2, 2, 1'b1, 0);
    plan_cw(1, RATE_2_3, 4, 1'b0, 0);
    cws[n_cw-1].ded_il_outer = 3;
    plan_cw(1, RATE_1_2, 2, 1'b1, 1);
    wait_records(n_cw, "ecc errors");

    // abort of a job in mid-pass; the next job decodes normally
    first = n_cw;
    for (int i = 0; i < 3; i++) begin
      plan_cw(2, (i % 2) ? RATE_2_3 : RATE_1_2, 16, 1'b0, 0);
      cws[n_cw-1].expect_abort = 1'b1;
    end
    while (!(cws[first].outer_started == 2 && out_active && out_cw == first)) @(posedge clk);
    repeat (200) @(posedge clk);
    abort_job <= job_t'(2);
    abort <= 1'b1;
    repeat (40) @(posedge clk);
    abort <= 1'b0;
    for (int c = first; c < n_cw; c++) begin
      check(cws[c].accepted, $sformatf("codeword %0d accepted before the abort ended", c));
    end
    plan_cw(3, RATE_1_2, 2, 1'b1, 0);
    plan_cw(3, RATE_2_3, 3, 1'b1, 2);
    wait_records(n_cw, "abort");

    // a one-cycle abort while the job has one codeword decoding and one still filling
    first = n_cw;
    plan_cw(6, RATE_1_2, 16, 1'b0, 0);
    cws[n_cw-1].expect_abort = 1'b1;
    plan_held(6, RATE_2_3, 16, 1'b0, 0, 1'b1);
    while (!(cws[first].outer_started == 1 && out_active && out_cw == first)) @(posedge clk);
    check(cws[first+1].committed, "filling codeword accepted before the abort");
    abort_pulse(6);
    repeat (50) @(posedge clk);
    release_holds(first);
    plan_cw(7, RATE_1_2, 2, 1'b1, 0);
    wait_records(n_cw, "abort pulse before ready");

    // a second abort before the codewords of the first one are offered
    first = n_cw;
    plan_held(10, RATE_1_2, 3, 1'b1, 0, 1'b1);
    plan_held(11, RATE_2_3, 3, 1'b1, 0, 1'b1);
    wait_committed(n_cw - 1);
    abort_pulse(10);
    repeat (5) @(posedge clk);
    abort_pulse(11);
    plan_cw(12, RATE_1_2, 2, 1'b1, 1);
    repeat (20) @(posedge clk);
    release_holds(first);
    wait_records(n_cw, "two aborts in turn");

    // an abort of a codeword waiting behind one of an older job, and of the oldest and newest
    // of three waiting codewords
    first = n_cw;
    plan_held(20, RATE_1_2, 3, 1'b1, 2, 1'b0);
    plan_held(21, RATE_2_3, 3, 1'b0, 0, 1'b1);
    wait_committed(n_cw - 1);
    abort_pulse(21);
    release_holds(first);
    wait_records(n_cw, "abort behind an older job");
    first = n_cw;
    plan_held(22, RATE_1_2, 4, 1'b0, 0, 1'b1);
    plan_held(23, RATE_1_2, 2, 1'b1, 1, 1'b0);
    plan_held(22, RATE_2_3, 4, 1'b0, 0, 1'b1);
    wait_committed(n_cw - 1);
    abort_pulse(22);
    release_holds(first);
    wait_records(n_cw, "abort of three waiting codewords");

    // an abort of an id without codewords after the abort of a waiting codeword
    first = n_cw;
    plan_held(30, RATE_2_3, 3, 1'b1, 0, 1'b1);
    wait_committed(n_cw - 1);
    abort_pulse(30);
    repeat (3) @(posedge clk);
    abort_pulse(99);
    plan_cw(31, RATE_1_2, 2, 1'b1, 1);
    repeat (20) @(posedge clk);
    release_holds(first);
    wait_records(n_cw, "abort of an unused id");

    // codewords accepted after an abort of their id, and in its cycle, keep decoding
    first = n_cw;
    plan_held(40, RATE_1_2, 3, 1'b1, 0, 1'b1);
    wait_committed(n_cw - 1);
    abort_pulse(40);
    plan_cw(40, RATE_2_3, 2, 1'b1, 1);
    repeat (20) @(posedge clk);
    release_holds(first);
    wait_records(n_cw, "id reused after an abort");
    first = n_cw;
    plan_held(50, RATE_1_2, 3, 1'b1, 0, 1'b1);
    wait_committed(n_cw - 1);
    abort_request(50, 1'b1);
    plan_cw(50, RATE_1_2, 2, 1'b1, 1);
    abort_wait();
    release_holds(first);
    wait_records(n_cw, "acceptance in the abort cycle");

    // watchdog on codewords that never pass
    first = n_cw;
    wdog_cycles <= 32'd5000;
    for (int i = 0; i < 3; i++) begin
      plan_cw(4, RATE_1_2, 16, 1'b1, 0);
      cws[n_cw-1].expect_wdog = 1'b1;
    end
    wait_records(n_cw, "watchdog");
    wdog_cycles <= '0;
    plan_cw(5, RATE_2_3, 2, 1'b1, 1);
    plan_cw(5, RATE_1_2, 3, 1'b1, 0);
    wait_records(n_cw, "after watchdog");

    check(!wdog_stuck, "no stuck cancel");

    // an abort or watchdog expiry from two cycles before the done of outer pass 1 to two after
    // it, on a codeword that passes at that pass and on one that never passes; from the done on
    // a pass that ends the decode keeps its result, and one that does not is stopped after it
    hook_busy_low = 1'b1;
    for (int wdog = 0; wdog < 2; wdog++) begin
      for (int at = 2; at >= -2; at--) begin
        for (int ends = 0; ends < 2; ends++) begin
          int  c;
          bit  stopped;
          c = n_cw;
          plan_cw(60 + c % 100, RATE_1_2, 4, 1'b1, ends);
          stopped = at >= 1 || ends == 0;
          if (wdog != 0) cws[c].expect_wdog = stopped;
          else cws[c].expect_abort = stopped;
          hook_job  = cws[c].desc.job;
          hook_pass = 1;
          hook_at   = at;
          hook_wdog = wdog != 0;
          hook_cw   = c;
          wait_records(n_cw, $sformatf("%s %0d cycles before the done of a pass that %s",
                                       wdog ? "expiry" : "abort", at,
                                       ends ? "ends the decode" : "does not end it"));
          check(hook_cw < 0 && hook_delay == 0, "stop request placed");
          check(cws[c].outer_done == ((at >= 2) ? 0 : 1), $sformatf(
                "outer passes completed after a stop %0d cycles before the done", at));
          wdog_cycles <= '0;
          @(posedge clk);
        end
      end
    end
    hook_busy_low = 1'b0;

    // an outer siso that never answers its cancel, then a reset in mid-traffic
    first = n_cw;
    wdog_cycles <= 32'd3000;
    out_deaf = 1'b1;
    for (int i = 0; i < 3; i++) begin
      plan_cw(6, (i == 1) ? RATE_2_3 : RATE_1_2, 16, 1'b0, 0);
      cws[n_cw-1].expect_wdog = 1'b1;
    end
    begin
      int start;
      start = cyc;
      while (!wdog_stuck && cyc < start + 20_000) @(posedge clk);
      check(wdog_stuck, "unanswered cancel raises the stuck flag");
      check(cyc - start > 3000 + 1024, "stuck flag not before the cancel bound");
    end
    repeat (int'($urandom_range(5, 50))) @(posedge clk);
    reset_models();
    wdog_cycles <= '0;
    out_deaf = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int c = first; c < n_cw; c++) begin
      if (!cws[c].recorded) begin
        cws[c].lost = 1'b1;
        lost++;
      end
    end
    offer_next  = n_cw;
    commit_next = n_cw;
    @(posedge clk);
    check(!wdog_stuck && idle, "reset clears the stuck flag and the codewords");
    plan_cw(7, RATE_2_3, 3, 1'b1, 2);
    plan_cw(7, RATE_1_2, 2, 1'b0, 1);
    plan_cw(7, RATE_1_2, 4, 1'b1, 0);
    wait_records(n_cw, "after reset");

    for (int c = 0; c < n_cw; c++) begin
      if (!cws[c].lost && cws[c].sync_lost)
        check(cws[c].recorded && !cws[c].released, $sformatf(
              "codeword %0d that lost sync recorded without a release", c));
      else if (!cws[c].lost)
        check(cws[c].recorded && cws[c].released, $sformatf("codeword %0d recorded and released", c
              ));
    end
    $display("%0d codewords, %0d cycles with two codewords in flight", n_cw, overlap_cycles);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_iterctl: failures");
    $finish;
  end

endmodule
