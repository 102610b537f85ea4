  localparam logic [11:0] REG_CNT_LOCK_COUNT = 12'h108;
  localparam logic [31:0] JOB_CMD_FLUSH = 32'h2;
  localparam logic [31:0] JOB_CMD_ABORT = 32'h4;
  localparam int unsigned FLAG_ABORTED = 6;
  localparam int unsigned END_BY_COUNT = 0;
  localparam int unsigned END_BY_FLUSH = 1;

  // how the first job of a change ends
  localparam int CHANGE_COUNT = 0;
  localparam int CHANGE_FLUSH = 1;
  localparam int CHANGE_ABORT = 2;

  // slot beats from the first beat of the input to the end of frame n of a list
  function automatic longint unsigned beats_through(ref top_frame frames[$], input int n);
    longint unsigned beats;
    beats = 0;
    for (int i = 0; i <= n; i++) beats += frames[i].shape.frame_beats;
    return beats;
  endfunction

  task automatic wait_slot_beats(input longint unsigned beats, input longint unsigned timeout,
                                 input string what);
    longint unsigned start;
    start = cycle;
    while (slot_beats < beats && cycle - start < timeout) @(posedge clk);
    check(slot_beats >= beats, $sformatf("%s: slot beat %0d not reached in %0d cycles", what,
                                         beats, timeout));
  endtask

  // one inner pass of a codeword at the stated rate of 64 slots a cycle
  function automatic int unsigned inner_pass_cycles(input int mode);
    return (15_120 / (mode + 4)) * ppm_order(mode) / LANES / 4;
  endfunction

  task automatic wait_job_end(input logic [7:0] id, input longint unsigned timeout,
                              input string what);
    reg_wait(REG_JOB_STATUS, 32'h04FF_0000, {5'd0, 1'b1, 2'd0, id, 16'd0}, timeout, what);
  endtask

  // a codeword stopped in mid-decode: the record against the model at the passes it completed
  function automatic void check_stopped_job(input top_record rec, input top_frame frame,
                                            input job_t job, input int unsigned seq,
                                            input int unsigned flag, input string what);
    logic [7:0] status[STATUS_BYTES];
    logic [7:0] decided[];
    int         iters;
    bit         crc;
    if (!frame.decoded) frame.decode(job);
    iters = rec.iters();
    crc = iters != 0 && apz_m_crc_ok(frame.h, 2 * iters) != 0;
    check(rec.flag(flag) && !rec.flag(F_GOOD), $sformatf(
          "%s: FLAGS 0x%03h without bit %0d or with GOOD", what, rec.flags(), flag));
    check(iters < frame.iters, $sformatf("%s: ITERS %0d, the model runs %0d", what, iters,
                                         frame.iters));
    check(!rec.flag(F_HAS_DATA) || iters != 0, $sformatf(
          "%s: data without a completed pass", what));
    expected_status(job, seq, iters, crc, frame.ovf, 32'(1 << flag), rec.flag(F_HAS_DATA),
                    status);
    compare_status(rec, status, what);
    if (rec.flag(F_HAS_DATA) && iters != 0) begin
      frame.decisions(2 * iters, decided);
      check_eq(bytes_differing(rec.data, decided), 0, $sformatf(
               "%s: frame bytes differing from the model's decisions", what));
    end
    $display("%s: ITERS %0d of %0d, FLAGS 0x%03h", what, iters, frame.iters, rec.flags());
  endfunction

  function automatic void add_overflow(input top_frame frame, input int symbol);
    int pulse;
    pulse = apz_m_sym_slot(frame.h, symbol);
    for (int k = 1; k <= NZ_MAX; k++) begin
      int slot;
      slot = (pulse + k) % ppm_order(frame.mode);
      apz_m_set_rx(frame.h, frame.slot_beat(symbol, slot), slot % LANES, 1, 0);
    end
  endfunction

  function automatic void show_frames(ref top_frame frames[$]);
    foreach (frames[i])
      $display("frame %0d (%s): model iterations %0d, crc %0b, overflowed symbols %0d, marker hits %0d",
               i, mode_name(frames[i].mode, frames[i].rate), frames[i].iters, frames[i].crc,
               frames[i].ovf, marker_hits(frames[i]));
  endfunction

  // iteration 1 pass, a double flip in mid-decode with the next codeword behind it, overflow
  task automatic test_errors_128();
    localparam int KS_WEAK = 900;
    localparam int KB = 10;
    localparam int LIMIT = 6;
    localparam int OVF_SYMBOL = 700;
    localparam int INJECT_AFTER = 6_000;
    localparam int CLEAN = 0;
    localparam int DED = 1;
    localparam int AFTER_DED = 2;
    localparam int OVERFLOW = 3;
    localparam int FRAMES = 4;
    top_frame    frames[$];
    top_record   list  [$];
    job_t        job;
    logic [31:0] data;
    u_watchdog.set_limit(400_000);

    job = make_job(8'hA1, LIMIT, 1, apz_m_nominal_scale(KS_WEAK, KB), apz_m_nominal_erase(KS_WEAK),
                   0, MODE_M128, RATE_23);
    for (int i = 0; i < FRAMES; i++)
      frames.push_back(new_frame(seed * 100 + i, (i == DED) ? KS_WEAK : 0, KB, MODE_M128, RATE_23));
    clean_marker(frames[DED].h);
    add_overflow(frames[OVERFLOW], OVF_SYMBOL);
    foreach (frames[i]) frames[i].decode(job);
    show_frames(frames);
    check(frames[CLEAN].iters == 1 && frames[CLEAN].crc, "input: clean codeword not passing at iteration 1");
    check(frames[DED].iters == LIMIT, "input: weak codeword stops before the limit");
    check(frames[AFTER_DED].iters == 1 && frames[AFTER_DED].crc, "input: codeword after the error not passing");
    check(frames[OVERFLOW].ovf == 1 && frames[OVERFLOW].crc,
          "input: overflow codeword without one overflowed symbol or failing its CRC");

    axi_random(80, 5, 20);
    u_slot_source.gap_percent = 0;
    setup_ring(16);
    set_sync(MODE_M128);
    push_job(job);
    reg_write(REG_IRQ_STATUS, 32'h1FFF);
    reg_write(REG_CTRL, CTRL_ENABLE);
    foreach (frames[i]) feed_frame(frames[i].h);
    feed_on = 1'b1;

    // armed in mid-decode of the weak codeword, while the next one fills
    wait_slot_beats(beats_through(frames, DED), 200_000, "weak codeword");
    wait_cycles(INJECT_AFTER);
    check_eq(records_valid(), 1, "records when the injection is armed");
    $display("%0d: double-bit injection armed", cycle);
    reg_write(REG_INJ_CMD, INJ_EXTR | INJ_DOUBLE);

    wait_records(FRAMES, 300_000, "errors at M = 128");
    wait_cycles(50);
    check_sequence(0, 0, FRAMES, list);
    if (list.size() != FRAMES) return;

    check_decoded(list[CLEAN], frames[CLEAN], job, CLEAN, "clean codeword");
    check(list[CLEAN].flag(F_GOOD) && list[CLEAN].iters() == 1,
          "clean codeword: not good at iteration 1");
    check_stopped_job(list[DED], frames[DED], job, DED, F_ECC_DED, "double-bit error");
    check_decoded(list[AFTER_DED], frames[AFTER_DED], job, AFTER_DED, "codeword after the error");
    check(list[AFTER_DED].flag(F_GOOD), "codeword after the double-bit error not good");
    check_decoded(list[OVERFLOW], frames[OVERFLOW], job, OVERFLOW, "overflow codeword");
    check(list[OVERFLOW].flag(F_OVERFLOW) && list[OVERFLOW].flag(F_CRC_OK) &&
          !list[OVERFLOW].flag(F_GOOD), "overflow codeword: not failed with OVERFLOW and CRC_OK");

    reg_read(REG_CNT_EXT_DED, data);
    check(data != 0, "CNT_EXT_DED after the double-bit error");
    begin
      int unsigned overflowed;
      overflowed = 0;
      foreach (frames[i]) if (frames[i].ovf != 0) overflowed++;
      reg_check(REG_CNT_OVF_CW, 32'hFFFF_FFFF, overflowed, "CNT_OVF_CW");
    end
    reg_check(REG_CNT_GOOD, 32'hFFFF_FFFF, 2, "CNT_GOOD");
    reg_check(REG_CNT_FAILED, 32'hFFFF_FFFF, 2, "CNT_FAILED");
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_ECC_DED), 32'(1 << IRQ_ECC_DED), "IRQ_STATUS.ECC_DED");
  endtask

  // an erasure burst over a marker in LOCK, then an all-erased codeword
  task automatic test_errors_128_sync();
    localparam int LIMIT = 5;
    localparam int MARKER_BURST = 2;
    localparam int ERASED = 3;
    localparam int FRAMES = 4;
    top_frame      frames[$];
    top_record     list  [$];
    job_t          job;
    logic     [31:0] data;
    u_watchdog.set_limit(400_000);

    job = make_job(8'hA2, LIMIT, 1, 24, 36, 0, MODE_M128, RATE_23);
    for (int i = 0; i < FRAMES; i++)
      frames.push_back(new_frame(seed * 100 + 10 + i, 0, 0, MODE_M128, RATE_23));
    erase_beats(frames[MARKER_BURST].h, 4, frames[MARKER_BURST].shape.marker_beats + 12);
    erase_beats(frames[ERASED].h, frames[ERASED].shape.marker_beats,
                frames[ERASED].shape.frame_beats - 1);
    foreach (frames[i]) frames[i].decode(job);
    show_frames(frames);
    check(marker_hits(frames[MARKER_BURST]) < lock_threshold(MODE_M128),
          "input: erasure burst leaves the marker hit");
    check(marker_hits(frames[ERASED]) >= lock_threshold(MODE_M128),
          "input: marker of the all-erased codeword missed");
    check(frames[MARKER_BURST].crc, "input: codeword behind the erased marker fails");
    check(frames[ERASED].iters == LIMIT && !frames[ERASED].crc, "input: all-erased codeword passes");

    axi_random(80, 5, 20);
    u_slot_source.gap_percent = 0;
    setup_ring(16);
    set_sync(MODE_M128);
    push_job(job);
    reg_write(REG_IRQ_STATUS, 32'h1FFF);
    reg_write(REG_CTRL, CTRL_ENABLE);
    foreach (frames[i]) feed_frame(frames[i].h);
    feed_on = 1'b1;

    // FLYWHEEL after the missed marker, LOCK again at the next one
    wait_slot_beats(beats_through(frames, MARKER_BURST - 1) + frames[MARKER_BURST].shape.marker_beats +
                    LOCK_LATENCY, 200_000, "erased marker");
    reg_check(REG_STATUS, 32'h3, SYNC_STATE_FLYWHEEL, "STATUS.SYNC after the erased marker");
    wait_slot_beats(beats_through(frames, MARKER_BURST) + frames[ERASED].shape.marker_beats +
                    LOCK_LATENCY, 200_000, "marker after the burst");
    reg_check(REG_STATUS, 32'h3, SYNC_LOCK, "STATUS.SYNC at the marker after the burst");

    wait_records(FRAMES, 300_000, "sync and erasures at M = 128");
    wait_cycles(50);
    check_sequence(0, 0, FRAMES, list);
    if (list.size() != FRAMES) return;
    foreach (list[i]) check_decoded(list[i], frames[i], job, i, $sformatf("seq %0d", i));
    check(list[MARKER_BURST].flag(F_GOOD), "codeword behind the erased marker not good");
    check(list[ERASED].iters() == LIMIT && !list[ERASED].flag(F_GOOD),
          "all-erased codeword: not run to the limit, or good");

    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 0, "CNT_LOCK_LOSS with the marker burst");
    reg_check(REG_CNT_LOCK_COUNT, 32'hFFFF_FFFF, 1, "CNT_LOCK");
    reg_check(REG_CNT_FAILED, 32'hFFFF_FFFF, 1, "CNT_FAILED");
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_LOSS), 0, "IRQ_STATUS.LOSS");
    reg_check(REG_STATUS, 32'h3, SYNC_LOCK, "STATUS.SYNC at the end");
  endtask

  // write data held from the first record until a codeword is dropped, codewords arriving
  task automatic test_errors_128_stall();
    localparam int unsigned MOST_FRAMES = 10;
    localparam int unsigned STALL_LIMIT = 300_000;
    top_frame        frames[$];
    top_record       list  [$];
    job_t            job;
    int unsigned     count;
    logic     [31:0] drops;
    logic     [31:0] drop_beats;
    longint unsigned start;
    u_watchdog.set_limit(500_000);

    job = make_job(8'hA3, 4, 1, 24, 40, 0, MODE_M128, RATE_23);
    axi_random(70, 0, 30);
    u_slot_source.gap_percent = 0;
    setup_ring(16);
    set_sync(MODE_M128);
    push_job(job);
    reg_write(REG_CTRL, CTRL_ENABLE);
    fork
      ring_consumer();
    join_none
    start_consumer();
    for (int i = 0; i < 3; i++) begin
      frames.push_back(new_frame(seed * 100 + 20 + i, 0, 0, MODE_M128, RATE_23));
      feed_frame(frames[i].h);
    end
    feed_on = 1'b1;

    wait_records(1, 200_000, "before the stall");
    $display("%0d: write data stalled", cycle);
    u_memory.stall_w(STALL_LIMIT);
    start = cycle;
    drops = 0;
    while (drops == 0 && cycle - start < STALL_LIMIT &&
           (frames.size() < MOST_FRAMES || feed_q.size() != 0)) begin
      if (feed_q.size() == 0 && frames.size() < MOST_FRAMES) begin
        frames.push_back(new_frame(seed * 100 + 20 + frames.size(), 0, 0, MODE_M128, RATE_23));
        feed_frame(frames[$].h);
      end
      wait_cycles(1_000);
      reg_read(REG_CNT_DROP_CW, drops);
    end
    check(drops != 0, "no codeword dropped while the write data was held");
    u_memory.stall_w(0);
    $display("%0d: write data released after %0d cycles, %0d frames sent", cycle, cycle - start,
             frames.size());

    // one more codeword after the release
    frames.push_back(new_frame(seed * 100 + 20 + frames.size(), 0, 0, MODE_M128, RATE_23));
    feed_frame(frames[$].h);
    feed_wait_empty(200_000);
    drain_records(200_000, count);
    consumer_stop();

    check_sequence(0, 0, count, list);
    check_by_content(list, frames, job, 0);
    reg_read(REG_CNT_DROP_CW, drops);
    reg_read(REG_CNT_DROP_BEAT, drop_beats);
    $display("%0d records, %0d codewords dropped, %0d beats dropped", count, drops, drop_beats);
    check_eq(count + drops, frames.size(), "records and dropped codewords against the frames sent");
    check_eq(drop_beats, drops * codeword_beats(MODE_M128), "CNT_DROP_BEAT against CNT_DROP_CW");
    check(list.size() != 0 && bytes_differing(list[$].data, frames[$].user) == 0,
          "codeword after the release not the last record");
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_DROP), 32'(1 << IRQ_DROP), "IRQ_STATUS.DROP");
    reg_check(REG_CNT_RECORDS, 32'hFFFF_FFFF, count, "CNT_RECORDS");
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 0, "CNT_LOCK_LOSS");
  endtask

  // two jobs of different M and rate back to back, the old job's last codeword decoding while
  // the new job's first one is taken. A gap holds the slot input idle for that many cycles after
  // the old job's last beat, so that the search at the new M waits for the beat after it.
  task automatic test_job_change(input int old_mode, input int old_rate, input int new_mode,
                                 input int new_rate, input int weak_ks, input int old_limit,
                                 input int how, input int gap = 0);
    localparam int KB = 10;
    localparam int FRAMES = 4;
    top_frame        frames[$];
    top_record       list  [$];
    job_t            old_job;
    job_t            new_job;
    job_t            jobs  [FRAMES];
    longint unsigned old_end;
    longint unsigned commit_beat;
    longint unsigned commit_cycle;
    int unsigned     count;
    int unsigned     good;
    logic     [31:0] data;
    u_watchdog.set_limit(600_000);

    old_job = make_job(8'hB1, old_limit, 1, apz_m_nominal_scale(weak_ks, KB),
                       apz_m_nominal_erase(weak_ks), (how == CHANGE_FLUSH) ? 0 : 2, old_mode,
                       old_rate);
    new_job = make_job(8'hB2, 4, 1, 24, 28, (how == CHANGE_ABORT) ? 0 : 2, new_mode, new_rate);
    frames.push_back(new_frame(seed * 100 + 30, 0, 0, old_mode, old_rate));
    frames.push_back(new_frame(seed * 100 + 31, weak_ks, KB, old_mode, old_rate));
    frames.push_back(new_frame(seed * 100 + 32, 0, 0, new_mode, new_rate));
    frames.push_back(new_frame(seed * 100 + 33, 0, 0, new_mode, new_rate));
    clean_marker(frames[1].h);
    jobs = '{old_job, old_job, new_job, new_job};
    foreach (frames[i]) frames[i].decode(jobs[i]);
    show_frames(frames);
    check(frames[0].iters == 1 && frames[2].iters == 1 && frames[3].iters == 1,
          "input: clean codewords not passing at iteration 1");
    check(frames[1].iters == old_limit, "input: weak codeword stops before the limit");
    old_end = beats_through(frames, 1);
    commit_beat = beats_through(frames, 2) + frames[3].shape.marker_beats + LOCK_LATENCY;

    axi_random(100, 0, 0);
    u_slot_source.gap_percent = 0;
    setup_ring(16);
    push_job(old_job);
    push_job(new_job);
    reg_check(REG_JOB_STATUS, 32'h0000_FF03, {16'd0, old_job.id, 8'd2}, "JOB_STATUS with two jobs");
    reg_write(REG_IRQ_STATUS, 32'h1FFF);
    reg_write(REG_CTRL, CTRL_ENABLE);
    if (gap == 0) begin
      foreach (frames[i]) feed_frame(frames[i].h);
    end else begin
      feed_frame(frames[0].h);
      feed_frame(frames[1].h);
      fork
        begin
          while (slot_beats < old_end) @(posedge clk);
          wait_cycles(gap);
          check_eq(slot_beats, old_end, "slot beats taken while the input is idle");
          $display("%0d: slot input idle for %0d cycles after the old job's last beat", cycle, gap);
          feed_frame(frames[2].h);
          feed_frame(frames[3].h);
        end
      join_none
    end
    feed_on = 1'b1;

    // the old job ends while its last codeword fills, and both orders run on the reset thresholds
    if (how == CHANGE_FLUSH) begin
      reg_wait(REG_NEXT_SEQ, 32'hFFFF, 2, 100_000, "second codeword of the old job accepted");
      check(slot_beats < old_end, "old job's second codeword accepted after its last beat");
      reg_write(REG_JOB_CMD, JOB_CMD_FLUSH);
    end
    wait_job_end(old_job.id, 100_000, "end of the old job");
    reg_read(REG_JOB_STATUS, data);
    check(slot_beats < old_end, $sformatf(
          "old job ended at slot beat %0d, not while its last codeword filled (ends at %0d)",
          slot_beats, old_end));
    check_eq(data[25:24], (how == CHANGE_FLUSH) ? END_BY_FLUSH : END_BY_COUNT,
             "JOB_STATUS.LAST_END of the old job");
    check_eq(data[15:8], new_job.id, "JOB_STATUS.HEAD_JOB after the old job");

    // the new job's first codeword is committed at the marker after it
    wait_slot_beats(commit_beat, 300_000, "second marker of the new job");
    commit_cycle = cycle;
    reg_check(REG_NEXT_SEQ, 32'hFFFF, FRAMES, "NEXT_SEQ after the new job's second marker");
    check_eq(records_valid(), 1, "records when the new job's codewords are taken");
    if (how == CHANGE_ABORT) begin
      $display("%0d: abort of job 0x%02h", cycle, old_job.id);
      reg_write(REG_JOB_CMD, JOB_CMD_ABORT | 32'(old_job.id) << 8);
    end

    feed_wait_empty(300_000);
    drain_records(300_000, count);
    check_sequence(0, 0, FRAMES, list);
    if (list.size() != FRAMES) return;
    check_decoded(list[0], frames[0], old_job, 0, "old job, first codeword");
    if (how == CHANGE_ABORT) check_stopped_job(list[1], frames[1], old_job, 1, FLAG_ABORTED, "aborted codeword");
    else check_decoded(list[1], frames[1], old_job, 1, "old job, last codeword");
    check_decoded(list[2], frames[2], new_job, 2, "new job, first codeword");
    check_decoded(list[3], frames[3], new_job, 3, "new job, second codeword");
    $display("records at cycles %0d %0d %0d %0d, new job's codewords taken at %0d", list[0].cycle,
             list[1].cycle, list[2].cycle, list[3].cycle, commit_cycle);

    // the new codeword needs one inner pass at least, so it decoded beside the old one
    if (how != CHANGE_ABORT)
      check(list[2].cycle - list[1].cycle < inner_pass_cycles(new_mode), $sformatf(
            "new job's first record %0d cycles after the old job's last, one inner pass is %0d",
            list[2].cycle - list[1].cycle, inner_pass_cycles(new_mode)));

    good = 0;
    foreach (list[i]) if (list[i].flag(F_GOOD)) good++;
    reg_check(REG_CNT_GOOD, 32'hFFFF_FFFF, good, "CNT_GOOD");
    reg_check(REG_CNT_FAILED, 32'hFFFF_FFFF, FRAMES - good, "CNT_FAILED");
    reg_check(REG_CNT_RECORDS, 32'hFFFF_FFFF, FRAMES, "CNT_RECORDS");
    reg_check(REG_CNT_LOCK_COUNT, 32'hFFFF_FFFF, 2, "CNT_LOCK, one acquisition at each M");
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 0, "CNT_LOCK_LOSS at the change of M");
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, "CNT_DROP_CW");
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_LOSS), 0, "IRQ_STATUS.LOSS");
    reg_check(REG_STATUS, 32'h3, SYNC_LOCK, "STATUS.SYNC at the end");
    if (how == CHANGE_ABORT)
      reg_check(REG_JOB_STATUS, 32'h07FF_FF03, {5'd0, 1'b1, 2'd0, old_job.id, new_job.id, 8'd1},
                "JOB_STATUS after an abort of the old job");
    else
      reg_check(REG_JOB_STATUS, 32'h07FF_FF03, {5'd0, 1'b1, 2'd0, new_job.id, 16'd0},
                "JOB_STATUS after the new job's count");
  endtask

  // abort of a job while one of its codewords has ended its decode and waits for the DMA, held
  // on its write responses (+hold=bresp) or by a full ring of two entries (+hold=ring), and a
  // later one still decodes
  task automatic test_abort_decoded();
    localparam int KS = 1200;
    localparam int KB = 10;
    localparam int KS_WEAK = 500;
    localparam int LIMIT = 16;
    // the clean codeword before the weak one passes at iteration 1, about 2,000 cycles after
    // its last beat, so it has ended one frame period and STOP_AFTER before the abort
    localparam int STOP_AFTER = 3_000;
    localparam int RELEASE_AFTER = 2_000;
    // frame roles: the first record in writing or in the ring, the codeword waiting for the DMA,
    // the weak one decoding and the next one filling at the abort, then the next job
    localparam int IN_DMA = 0;
    localparam int DECODED = 1;
    localparam int DECODING = 2;
    localparam int FILLING = 3;
    localparam int FIRST_OF_NEXT_JOB = 4;
    localparam int FRAMES = 7;
    top_frame        frames[$];
    top_record       list  [$];
    job_t            job;
    job_t            next_job;
    string           hold;
    int              period;
    int unsigned     count;
    int unsigned     good;
    int unsigned     bursts_held;
    logic     [31:0] handed_good;
    logic     [31:0] handed_failed;
    logic     [31:0] data;
    logic     [ 7:0] status[STATUS_BYTES];
    hold = "bresp";
    void'($value$plusargs("hold=%s", hold));
    check(hold == "bresp" || hold == "ring", $sformatf("testbench: unknown +hold=%s", hold));
    period = frame_beats(MODE_M16);
    u_watchdog.set_limit(64'(FRAMES + 4) * 64'(period) * 2 + 200_000);

    job = make_job(8'hD1, LIMIT, 1, apz_m_nominal_scale(KS, KB), apz_m_nominal_erase(KS), 0);
    next_job = make_job(8'hD2, LIMIT, 1, job.scale, job.erase, 0);
    for (int i = 0; i < FRAMES; i++) begin
      if (i == DECODING) begin
        frames.push_back(new_frame(seed * 100 + i, KS_WEAK, KB));
        clean_marker(frames[i].h);
      end else begin
        frames.push_back(new_frame(seed * 100 + i, 0, 0));
      end
      frames[i].decode((i < FIRST_OF_NEXT_JOB) ? job : next_job);
      $display("frame %0d: model iterations %0d, crc %0b", i, frames[i].iters, frames[i].crc);
      if (i == DECODING)
        check(frames[i].iters == LIMIT && !frames[i].crc, $sformatf(
              "input: weak frame %0d passes before the limit", i));
      else
        check(frames[i].iters == 1 && frames[i].crc, $sformatf(
              "input: clean frame %0d not passing at iteration 1", i));
    end

    axi_random(100, 0, 0);
    u_slot_source.gap_percent = 0;
    setup_ring((hold == "ring") ? 2 : 16);
    set_sync(MODE_M16);
    push_job(job);
    push_job(next_job);
    reg_write(REG_IRQ_STATUS, 32'h1FFF);
    if (hold == "bresp") u_memory.b_stall = 1'b1;
    reg_write(REG_CTRL, CTRL_ENABLE);
    fork
      ring_consumer();
    join_none
    if (hold == "bresp") start_consumer();
    foreach (frames[i]) feed_frame(frames[i].h);
    feed_on = 1'b1;

    // abort while the weak codeword decodes and the next one fills
    while (feed_items_done < DECODING + 1) @(posedge clk);
    wait_cycles(STOP_AFTER);
    check(feed_items_done == FILLING, "testbench: the codeword after the weak one has been received");
    reg_check(REG_NEXT_SEQ, 32'hFFFF, FILLING + 1, "NEXT_SEQ at the abort");
    if (hold == "ring") begin
      check_eq(records_valid(), 1, "records at the abort with a ring of two entries");
      reg_check(REG_RING_WR_IDX, 32'hFFFF, 1, "RING_WR_IDX at the abort, the ring full");
    end else begin
      check_eq(records_valid(), 0, "records at the abort with the write responses held");
    end
    reg_read(REG_CNT_GOOD, handed_good);
    reg_read(REG_CNT_FAILED, handed_failed);
    bursts_held = u_memory.bursts.size();
    $display("%0d: abort of job 0x%02h, %0d results handed to the DMA, %0d bursts issued",
             cycle, job.id, handed_good + handed_failed, bursts_held);
    check(handed_failed == 0, "a codeword reported failed before the abort");
    reg_write(REG_JOB_CMD, JOB_CMD_ABORT | 32'(job.id) << 8);

    // the DMA released once the abort has taken effect
    wait_cycles(RELEASE_AFTER);
    $display("%0d: DMA released", cycle);
    if (hold == "bresp") u_memory.b_stall = 1'b0;
    else start_consumer();

    feed_wait_empty(4 * period);
    drain_records(300_000, count);
    consumer_stop();
    check_sequence(0, 0, FRAMES, list);
    if (list.size() != FRAMES) return;

    // decoded before the abort: the model's decisions and CRC, without ABORTED
    foreach (list[i]) $display("seq %0d: ITERS %0d, FLAGS 0x%03h", i, list[i].iters(),
                               list[i].flags());
    for (int i = IN_DMA; i <= DECODED; i++) begin
      check_decoded(list[i], frames[i], job, i, $sformatf("seq %0d, decoded before the abort", i));
      check(!list[i].flag(FLAG_ABORTED) && list[i].flag(F_GOOD) && list[i].flag(F_CRC_OK),
            $sformatf("seq %0d, decoded before the abort: FLAGS 0x%03h with ABORTED or without GOOD",
                      i, list[i].flags()));
    end

    // stopped by the abort
    check_stopped_job(list[DECODING], frames[DECODING], job, DECODING, FLAG_ABORTED,
                      "aborted in mid-decode");
    expected_status(job, FILLING, 0, 1'b0, 0, 32'(1 << FLAG_ABORTED), 1'b0, status);
    compare_status(list[FILLING], status, "aborted while filling");

    // the next job as the model
    for (int i = FIRST_OF_NEXT_JOB; i < FRAMES; i++) begin
      check_decoded(list[i], frames[i], next_job, i, $sformatf("seq %0d, next job", i));
      check(list[i].flag(F_GOOD), $sformatf("seq %0d, next job: clean codeword not good", i));
    end

    good = 0;
    foreach (list[i]) if (list[i].flag(F_GOOD)) good++;
    reg_check(REG_CNT_GOOD, 32'hFFFF_FFFF, good, "CNT_GOOD");
    reg_check(REG_CNT_FAILED, 32'hFFFF_FFFF, FRAMES - good, "CNT_FAILED");
    reg_check(REG_CNT_RECORDS, 32'hFFFF_FFFF, FRAMES, "CNT_RECORDS");
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, "CNT_DROP_CW");
    reg_check(REG_JOB_STATUS, 32'h07FF_FF03, {5'd0, 1'b1, 2'd2, job.id, next_job.id, 8'd1},
              "JOB_STATUS after the abort");
    free_frames(frames);
  endtask
