  // a record against the model's decode of its frame at the record's ITERS: CRC_OK is the CRC
  // of those decisions, the bytes are those decisions, and a good record carries the bytes sent
  function automatic void fault_check_crc(input top_record rec, input top_frame frame,
                                          input job_t job, input string what);
    logic [7:0] decided[];
    int         iters;
    bit         crc;
    if (!frame.decoded) frame.decode(job);
    iters = rec.iters();
    if (iters > frame.iters) begin
      fail($sformatf("%s: ITERS %0d beyond the %0d iterations of the model", what, iters,
                     frame.iters));
      return;
    end
    crc = iters != 0 && apz_m_crc_ok(frame.h, 2 * iters) != 0;
    check_eq(rec.flag(F_CRC_OK), crc, $sformatf(
             "%s: CRC_OK against the model's CRC after %0d iterations", what, iters));
    if (rec.flag(F_HAS_DATA) && iters != 0) begin
      frame.decisions(2 * iters, decided);
      check_eq(bytes_differing(rec.data, decided), 0, $sformatf(
               "%s: frame bytes against the model's decisions after %0d iterations", what, iters));
    end
    if (rec.flag(F_GOOD)) begin
      check(rec.flag(F_CRC_OK) && rec.flag(F_HAS_DATA), $sformatf(
            "%s: good without CRC_OK or data", what));
      check_eq(bytes_differing(rec.data, frame.user), 0, $sformatf(
               "%s: good record whose bytes differ from the frame sent", what));
    end
  endfunction

  task automatic fault_wait_fed(input longint unsigned timeout, input string what);
    longint unsigned start;
    start = cycle;
    while (feed_q.size() != 0 && cycle - start < timeout) @(posedge clk);
    check(feed_q.size() == 0, $sformatf("%s: frame not taken in %0d cycles", what, timeout));
  endtask

  // the error paths of one job at one order and rate: a pass at iteration 1, a double-bit error
  // in the extrinsic memory of a decoding codeword with the next one filling, a double-bit error
  // in the channel buffer of a filling codeword, a symbol over NZ_MAX, a marker under an erasure
  // burst and an all-erased codeword
  task automatic test_faults();
    localparam int LIMIT = 6;
    localparam int CLEAN = 0;
    localparam int WEAK = 1;
    localparam int AFTER_WEAK = 2;
    localparam int CHANNEL_DED = 3;
    localparam int OVERFLOW = 4;
    localparam int MARKER_BURST = 5;
    localparam int ERASED = 6;
    localparam int LAST = 7;
    localparam int FRAMES = 8;
    top_frame        frames[$];
    top_record       list  [$];
    job_t            job;
    int              mode;
    int              rate;
    int              period;
    int              marker;
    int              good;
    int              overflowed;
    int              ks;
    logic     [31:0] data;
    string           name;
    mode = MODE_M16;
    rate = RATE_12;
    void'($value$plusargs("mode=%d", mode));
    void'($value$plusargs("rate=%d", rate));
    name = mode_name(mode, rate);
    period = frame_beats(mode);
    marker = marker_beats(mode);
    u_watchdog.set_limit(64'(FRAMES) * 64'(period) * 4 + 300_000);

    ks = ks_working(rate);
    job = make_job(8'hF1, LIMIT, 1, apz_m_nominal_scale(ks, kb_of(mode)), apz_m_nominal_erase(ks),
                   0, mode, rate);
    for (int i = 0; i < FRAMES; i++) begin
      if (i == WEAK) frames.push_back(pick_frame(job, seed * 100 + i, 1'b1, "weak"));
      else frames.push_back(new_frame(seed * 100 + i, 0, 0, mode, rate));
    end
    add_overflow(frames[OVERFLOW], frames[OVERFLOW].shape.codeword_beats /
                                   frames[OVERFLOW].shape.symbol_beats / 3);
    erase_beats(frames[MARKER_BURST].h, 4, marker + 12);
    erase_beats(frames[ERASED].h, marker, period - 1);
    foreach (frames[i]) frames[i].decode(job);
    show_frames(frames);
    check(frames[CLEAN].iters == 1 && frames[CLEAN].crc, $sformatf(
          "input: clean codeword not passing at iteration 1 at %s", name));
    check(frames[WEAK].iters == LIMIT && !frames[WEAK].crc, "input: weak codeword passes");
    check(frames[OVERFLOW].ovf == 1 && frames[OVERFLOW].crc,
          "input: overflow codeword without one overflowed symbol or failing its CRC");
    check(marker_hits(frames[MARKER_BURST]) < lock_threshold(mode),
          "input: erasure burst leaves the marker hit");
    check(frames[ERASED].iters == LIMIT && !frames[ERASED].crc,
          "input: all-erased codeword passes");

    axi_random(80, 5, 20);
    u_slot_source.gap_percent = 10;
    setup_ring(16);
    set_sync(mode);
    push_job(job);
    reg_write(REG_IRQ_STATUS, 32'h1FFF);
    reg_write(REG_CTRL, CTRL_ENABLE);
    fork
      ring_consumer();
    join_none
    start_consumer();
    foreach (frames[i]) feed_frame(frames[i].h);
    plan_frame_ends(frames, 0, FRAMES);
    feed_on = 1'b1;

    // extrinsic memory, in mid-decode of the weak codeword while the next one fills
    wait_frame_end(WEAK);
    wait_cycles(period * 2 / 5);
    $display("%0d: double flip armed into the extrinsic memory", cycle);
    reg_write(REG_INJ_CMD, INJ_EXTR | INJ_DOUBLE);

    // channel store, while its codeword fills
    wait_frame_end(CHANNEL_DED - 1);
    wait_cycles(period / 4);
    $display("%0d: double flip armed into the channel store", cycle);
    reg_write(REG_INJ_CMD, INJ_CHSTORE | INJ_DOUBLE);

    // FLYWHEEL after the erased marker, LOCK at the next one
    wait_slot_beats(beats_through(frames, MARKER_BURST - 1) + marker + LOCK_LATENCY,
                    4 * period, "erased marker");
    reg_check(REG_STATUS, 32'h3, SYNC_STATE_FLYWHEEL, "STATUS.SYNC after the erased marker");
    wait_slot_beats(beats_through(frames, MARKER_BURST) + marker + LOCK_LATENCY, 4 * period,
                    "marker after the burst");
    reg_check(REG_STATUS, 32'h3, SYNC_LOCK, "STATUS.SYNC at the marker after the burst");

    wait_records(FRAMES, 64'(FRAMES) * 64'(period) * 3 + 200_000, name);
    consumer_stop();
    wait_cycles(50);
    check_sequence(0, 0, FRAMES, list);
    if (list.size() != FRAMES) return;

    check_decoded(list[CLEAN], frames[CLEAN], job, CLEAN, "clean codeword");
    check(list[CLEAN].flag(F_GOOD) && list[CLEAN].iters() == 1,
          "clean codeword: not good at iteration 1");
    check_stopped_job(list[WEAK], frames[WEAK], job, WEAK, F_ECC_DED,
                      "double flip in the extrinsic memory");
    check(list[WEAK].iters() >= 1, "double flip in the extrinsic memory: no iteration completed");
    check_decoded(list[AFTER_WEAK], frames[AFTER_WEAK], job, AFTER_WEAK,
                  "codeword after the extrinsic error");
    check(list[AFTER_WEAK].flag(F_GOOD), "codeword after the extrinsic error not good");
    check_stopped_job(list[CHANNEL_DED], frames[CHANNEL_DED], job, CHANNEL_DED, F_ECC_DED,
                      "double flip in the channel store");
    check(list[CHANNEL_DED].iters() == 0 && !list[CHANNEL_DED].flag(F_HAS_DATA),
          "double flip in the channel store: an iteration completed, or data");
    check_decoded(list[OVERFLOW], frames[OVERFLOW], job, OVERFLOW, "overflow codeword");
    check(list[OVERFLOW].flag(F_OVERFLOW) && list[OVERFLOW].flag(F_CRC_OK) &&
          !list[OVERFLOW].flag(F_GOOD), "overflow codeword: not failed with OVERFLOW and CRC_OK");
    check_decoded(list[MARKER_BURST], frames[MARKER_BURST], job, MARKER_BURST,
                  "codeword behind the erased marker");
    check_decoded(list[ERASED], frames[ERASED], job, ERASED, "all-erased codeword");
    check(list[ERASED].iters() == LIMIT && !list[ERASED].flag(F_GOOD),
          "all-erased codeword: not run to the limit, or good");
    check_decoded(list[LAST], frames[LAST], job, LAST, "last codeword");
    check(list[LAST].flag(F_GOOD), "last codeword not good");
    foreach (list[i]) fault_check_crc(list[i], frames[i], job, $sformatf("%s seq %0d", name, i));

    good = 0;
    overflowed = 0;
    foreach (list[i]) if (i != WEAK && i != CHANNEL_DED && frames[i].crc && frames[i].ovf == 0) good++;
    foreach (frames[i]) if (frames[i].ovf != 0) overflowed++;
    reg_check(REG_CNT_GOOD, 32'hFFFF_FFFF, good, "CNT_GOOD");
    reg_check(REG_CNT_FAILED, 32'hFFFF_FFFF, FRAMES - good, "CNT_FAILED");
    reg_check(REG_CNT_OVF_CW, 32'hFFFF_FFFF, overflowed, "CNT_OVF_CW");
    reg_read(REG_CNT_CH_DED, data);
    check(data != 0, "CNT_CH_DED after the double flip in the channel store");
    reg_read(REG_CNT_EXT_DED, data);
    check(data != 0, "CNT_EXT_DED after the double flip in the extrinsic memory");
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, "CNT_DROP_CW");
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 1, "CNT_LOCK");
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 0, "CNT_LOCK_LOSS with the marker burst");
    reg_check(REG_IRQ_STATUS, 32'((1 << IRQ_ECC_DED) | (1 << IRQ_LOSS)), 32'(1 << IRQ_ECC_DED),
              "IRQ_STATUS ECC_DED set and LOSS clear");
    reg_check(REG_STATUS, 32'h3, SYNC_LOCK, "STATUS.SYNC at the end");
    free_frames(frames);
  endtask

  // erasure bursts over markers in LOCK at one order and rate: one miss keeps FLYWHEEL, a hit
  // clears the count, LOSS_COUNT misses in a row drop lock, and clean input regains it within
  // two codewords
  task automatic test_sync_hysteresis();
    localparam int FRAMES = 9;
    localparam int BURST_FIRST = 8;
    localparam int BURST_AFTER_MARKER = 40;
    localparam int NOT_ACCEPTED = 6;
    int              erased   [FRAMES] = '{0, 0, 1, 0, 1, 1, 1, 0, 0};
    int              state    [FRAMES] = '{1, 2, 3, 2, 3, 3, 0, 1, 2};
    top_frame        frames   [$];
    top_frame        expected [$];
    top_record       list     [$];
    job_t            job;
    int              mode;
    int              rate;
    int              period;
    int              marker;
    int unsigned     count;
    longint unsigned worst_clean;
    longint unsigned worst_marker;
    string           name;
    mode = MODE_M32;
    rate = RATE_12;
    void'($value$plusargs("mode=%d", mode));
    void'($value$plusargs("rate=%d", rate));
    name = mode_name(mode, rate);
    period = frame_beats(mode);
    marker = marker_beats(mode);
    u_watchdog.set_limit(64'(FRAMES + 3) * 64'(period) + 300_000);
    job = make_job(8'hC5, 3, 1, apz_m_nominal_scale(ks_working(rate), kb_of(mode)),
                   apz_m_nominal_erase(ks_working(rate)), 0, mode, rate);

    for (int i = 0; i < FRAMES; i++) begin
      frames.push_back(new_frame(seed * 100 + 40 + i, 0, 0, mode, rate));
      if (erased[i] != 0) erase_beats(frames[i].h, BURST_FIRST, marker + BURST_AFTER_MARKER);
      check(erased[i] == 0 || marker_hits(frames[i]) < lock_threshold(mode), $sformatf(
            "input: frame %0d marker still hit under the burst", i));
      if (i != NOT_ACCEPTED) expected.push_back(frames[i]);
      feed_frame(frames[i].h);
    end

    axi_random(90, 5, 10);
    u_slot_source.gap_percent = 0;
    setup_ring(16);
    set_sync(mode);
    push_job(job);
    reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_LOCK));
    reg_write(REG_CTRL, CTRL_ENABLE);
    fork
      ring_consumer();
    join_none
    start_consumer();
    sync_poll_start();
    feed_on = 1'b1;

    for (int i = 0; i < FRAMES; i++) begin
      string what;
      what = $sformatf("%s frame %0d", name, i);
      sync_wait_item_beat(i, marker + LOCK_LATENCY + 64, 3 * period, what);
      reg_check(REG_STATUS, 32'h3, state[i], $sformatf("%s: STATUS.SYNC %s expected", what,
                                                       sync_state_name(state[i])));
      reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, (i >= NOT_ACCEPTED) ? 1 : 0, $sformatf(
                "%s: CNT_LOCK_LOSS", what));
      reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_LOSS), (i >= NOT_ACCEPTED) ? 32'(1 << IRQ_LOSS) : 0,
                $sformatf("%s: IRQ_STATUS.LOSS", what));
      reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, (i >= 8) ? 2 : ((i >= 1) ? 1 : 0), $sformatf(
                "%s: CNT_LOCK", what));
      if (i == 1) reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_LOCK));
    end
    sync_poll_stop();
    check(sync_state_trace() == "SEARCH VERIFY LOCK FLYWHEEL LOCK FLYWHEEL SEARCH VERIFY LOCK",
          $sformatf("%s: STATUS.SYNC went %s", name, sync_state_trace()));

    check(irq_rises == 2, $sformatf("%0d lock interrupts, expected 2", irq_rises));
    worst_clean = 0;
    worst_marker = 0;
    sync_lock_bound($sformatf("%s after the last burst", name), period,
                    feed_item_start[NOT_ACCEPTED] + marker + BURST_AFTER_MARKER + 1,
                    feed_item_start[NOT_ACCEPTED + 1], worst_clean, worst_marker);
    sync_lock_summary($sformatf("at %s after %0d missed markers", name, LOSS_COUNT), period,
                      worst_clean, worst_marker);

    feed_wait_empty(2 * period);
    drain_records(300_000, count);
    consumer_stop();
    check_sequence(0, 0, count, list);
    check_eq(list.size(), expected.size(), "records against the codewords accepted");
    foreach (list[i]) begin
      string what;
      if (i >= expected.size()) break;
      what = $sformatf("%s seq %0d", name, i);
      check_decoded(list[i], expected[i], job, i, what);
      fault_check_crc(list[i], expected[i], job, what);
    end
    foreach (expected[i]) begin
      if (i < list.size() && erased[(i < NOT_ACCEPTED) ? i : i + 1] == 0)
        check(list[i].flag(F_GOOD), $sformatf("%s seq %0d: clean codeword not good", name, i));
    end
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, "CNT_DROP_CW");
    reg_check(REG_STATUS, 32'h3, SYNC_LOCK, "STATUS.SYNC at the end");
    free_frames(frames);
  endtask

  // double-bit errors in both memories while the write data channel is held and the job behind
  // changes M and rate; software paces the input by the interface's rule, so nothing is dropped
  task automatic test_fault_mix();
    localparam int unsigned STALL_LIMIT = 400_000;
    localparam int OLD_COUNT = 3;
    localparam int NEW_COUNT = 3;
    localparam int OLD_CLEAN = 0;
    localparam int OLD_WEAK = 1;
    localparam int OLD_CHANNEL_DED = 2;
    localparam int NEW_FIRST = 3;
    localparam int NEW_OVERFLOW = 4;
    localparam int FRAMES = OLD_COUNT + NEW_COUNT;
    top_frame        frames[$];
    job_t            jobs  [$];
    top_record       list  [$];
    job_t            old_job;
    job_t            new_job;
    int              old_mode;
    int              old_rate;
    int              new_mode;
    int              new_rate;
    int              old_period;
    int              new_period;
    int              good;
    logic     [31:0] data;
    longint unsigned stall_start;
    old_mode = MODE_M64;
    old_rate = RATE_23;
    new_mode = MODE_M16;
    new_rate = RATE_12;
    void'($value$plusargs("mode=%d", old_mode));
    void'($value$plusargs("rate=%d", old_rate));
    void'($value$plusargs("new_mode=%d", new_mode));
    void'($value$plusargs("new_rate=%d", new_rate));
    old_period = frame_beats(old_mode);
    new_period = frame_beats(new_mode);
    u_watchdog.set_limit(64'(FRAMES) * 64'(old_period + new_period) * 4 + STALL_LIMIT);

    old_job = make_job(8'hD1, 6, 1, apz_m_nominal_scale(ks_working(old_rate), kb_of(old_mode)),
                       apz_m_nominal_erase(ks_working(old_rate)), OLD_COUNT, old_mode, old_rate);
    new_job = make_job(8'hD2, 8, 1, apz_m_nominal_scale(ks_working(new_rate), kb_of(new_mode)),
                       apz_m_nominal_erase(ks_working(new_rate)), NEW_COUNT, new_mode, new_rate);
    for (int i = 0; i < FRAMES; i++) begin
      job_t job;
      job = (i < OLD_COUNT) ? old_job : new_job;
      jobs.push_back(job);
      if (i == OLD_WEAK) frames.push_back(pick_frame(job, seed * 100 + 60 + i, 1'b1, "weak"));
      else frames.push_back(new_frame(seed * 100 + 60 + i, 0, 0, job.mode, job.rate));
    end
    add_overflow(frames[NEW_OVERFLOW], 100);
    foreach (frames[i]) frames[i].decode(jobs[i]);
    show_frames(frames);
    foreach (frames[i]) begin
      if (i == OLD_WEAK) check(frames[i].iters == old_job.limit && !frames[i].crc,
                               "input: weak codeword passes");
      else check(frames[i].iters == 1 && frames[i].crc, $sformatf(
                 "input: frame %0d not passing at iteration 1", i));
    end
    check(frames[NEW_OVERFLOW].ovf == 1, "input: overflow codeword without one overflowed symbol");

    axi_random(80, 5, 20);
    u_slot_source.gap_percent = 10;
    setup_ring(16);
    set_sync(old_mode);
    set_sync(new_mode);
    push_job(old_job);
    push_job(new_job);
    reg_write(REG_IRQ_STATUS, 32'h1FFF);
    reg_write(REG_CTRL, CTRL_ENABLE);
    fork
      ring_consumer();
    join_none
    start_consumer();
    feed_on = 1'b1;

    // one frame at a time, each once the codewords held allow its marker
    for (int i = 0; i < FRAMES; i++) begin
      string what;
      what = $sformatf("frame %0d (%s)", i, mode_name(frames[i].mode, frames[i].rate));
      feed_pace((i == OLD_CLEAN + 1 || i == NEW_FIRST + 1) ? 1 : 2, STALL_LIMIT + 200_000, feed_on,
                what);
      feed_frame(frames[i].h);
      $display("%0d: %s queued, %0d records", cycle, what, records_valid());

      // the write data is held from the first record, which follows the second marker, until
      // the new order's first codeword is in
      if (i == OLD_WEAK) begin
        wait_records(1, 4 * old_period + 100_000, "first record");
        u_memory.stall_w(STALL_LIMIT);
        stall_start = cycle;
        $display("%0d: write data held", cycle);
      end

      // both flips while the third codeword fills and the weak one decodes
      if (i == OLD_CHANNEL_DED) begin
        while (feed_items_done < OLD_CHANNEL_DED) @(posedge clk);
        wait_cycles(old_period / 4);
        $display("%0d: double flip armed into the channel store", cycle);
        reg_write(REG_INJ_CMD, INJ_CHSTORE | INJ_DOUBLE);
        wait_cycles(old_period / 6);
        $display("%0d: double flip armed into the extrinsic memory", cycle);
        reg_write(REG_INJ_CMD, INJ_EXTR | INJ_DOUBLE);
      end
      if (i == NEW_FIRST) begin
        fault_wait_fed(4 * new_period, what);
        feed_wait_empty(4 * new_period);
        wait_cycles(new_period / 2);
        check_eq(records_valid(), 1, "records while the write data was held");
        reg_check(REG_NEXT_SEQ, 32'hFFFF, OLD_COUNT, "NEXT_SEQ while the write data was held");
        u_memory.stall_w(0);
        $display("%0d: write data released after %0d cycles", cycle, cycle - stall_start);
      end
      fault_wait_fed(4 * frames[i].shape.frame_beats + STALL_LIMIT, what);
    end
    feed_wait_empty(4 * new_period);

    wait_records(FRAMES, 64'(FRAMES) * 64'(old_period) * 3 + 200_000, "faults across the change");
    consumer_stop();
    wait_cycles(50);
    check_sequence(0, 0, FRAMES, list);
    if (list.size() != FRAMES) return;

    foreach (list[i]) begin
      string what;
      what = $sformatf("seq %0d (%s)", i, mode_name(frames[i].mode, frames[i].rate));
      case (i)
        OLD_WEAK: begin
          check_stopped_job(list[i], frames[i], jobs[i], i, F_ECC_DED,
                            $sformatf("%s, double flip in the extrinsic memory", what));
          check(list[i].iters() >= 1, $sformatf("%s: no iteration completed", what));
        end
        OLD_CHANNEL_DED: begin
          check_stopped_job(list[i], frames[i], jobs[i], i, F_ECC_DED,
                            $sformatf("%s, double flip in the channel store", what));
          check(list[i].iters() == 0 && !list[i].flag(F_HAS_DATA), $sformatf(
                "%s: an iteration completed, or data", what));
        end
        NEW_OVERFLOW: begin
          check_decoded(list[i], frames[i], jobs[i], i, what);
          check(list[i].flag(F_OVERFLOW) && list[i].flag(F_CRC_OK) && !list[i].flag(F_GOOD),
                $sformatf("%s: not failed with OVERFLOW and CRC_OK", what));
        end
        default: begin
          check_decoded(list[i], frames[i], jobs[i], i, what);
          check(list[i].flag(F_GOOD) && list[i].iters() == 1, $sformatf(
                "%s: not good at iteration 1", what));
        end
      endcase
      fault_check_crc(list[i], frames[i], jobs[i], what);
    end

    good = FRAMES - 3;
    reg_check(REG_CNT_GOOD, 32'hFFFF_FFFF, good, "CNT_GOOD");
    reg_check(REG_CNT_FAILED, 32'hFFFF_FFFF, 3, "CNT_FAILED");
    reg_check(REG_CNT_OVF_CW, 32'hFFFF_FFFF, 1, "CNT_OVF_CW");
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, "CNT_DROP_CW");
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 2, "CNT_LOCK");
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 0, "CNT_LOCK_LOSS");
    reg_read(REG_CNT_CH_DED, data);
    check(data != 0, "CNT_CH_DED after the double flip in the channel store");
    reg_read(REG_CNT_EXT_DED, data);
    check(data != 0, "CNT_EXT_DED after the double flip in the extrinsic memory");
    reg_check(REG_JOB_STATUS, 32'h3, 0, "JOB_STATUS.COUNT at the end");
    free_frames(frames);
  endtask

  // all-erased codewords back to back at the iteration limit of 16 under continuous input, with
  // the reset watchdog limit: each one reported failed at the limit or dropped whole, and the
  // clean codewords after them decoded good
  task automatic test_erased_limit();
    localparam int LIMIT = 16;
    localparam int ERASED_FIRST = 1;
    localparam int ERASED_COUNT = 4;
    localparam int CLEAN_AFTER = 2;
    localparam int FRAMES = 1 + ERASED_COUNT + CLEAN_AFTER;
    top_frame        frames[$];
    top_record       list  [$];
    job_t            job;
    int              mode;
    int              rate;
    int              period;
    int              next;
    int unsigned     count;
    int unsigned     erased_records;
    logic     [31:0] drops;
    logic     [31:0] drop_beats;
    string           name;
    mode = MODE_M128;
    rate = RATE_23;
    void'($value$plusargs("mode=%d", mode));
    void'($value$plusargs("rate=%d", rate));
    name = mode_name(mode, rate);
    period = frame_beats(mode);
    u_watchdog.set_limit(64'(FRAMES) * 64'(period) * 12 + 300_000);

    job = make_job(8'hE7, LIMIT, 1, apz_m_nominal_scale(ks_working(rate), kb_of(mode)),
                   apz_m_nominal_erase(ks_working(rate)), 0, mode, rate);
    for (int i = 0; i < FRAMES; i++) begin
      frames.push_back(new_frame(seed * 100 + 80 + i, 0, 0, mode, rate));
      if (i >= ERASED_FIRST && i < ERASED_FIRST + ERASED_COUNT)
        erase_beats(frames[i].h, frames[i].shape.marker_beats, period - 1);
      frames[i].decode(job);
    end
    show_frames(frames);
    foreach (frames[i]) begin
      if (i >= ERASED_FIRST && i < ERASED_FIRST + ERASED_COUNT)
        check(frames[i].iters == LIMIT && !frames[i].crc, "input: all-erased codeword passes");
      else check(frames[i].iters == 1 && frames[i].crc, "input: clean codeword not passing");
    end

    axi_random(90, 5, 10);
    u_slot_source.gap_percent = 0;
    setup_ring(16);
    set_sync(mode);
    push_job(job);
    reg_write(REG_IRQ_STATUS, 32'h1FFF);
    reg_write(REG_CTRL, CTRL_ENABLE);
    fork
      ring_consumer();
    join_none
    start_consumer();
    for (int i = 0; i < ERASED_FIRST + ERASED_COUNT; i++) feed_frame(frames[i].h);
    feed_on = 1'b1;

    // the clean codewords wait until their markers cannot be dropped
    for (int i = ERASED_FIRST + ERASED_COUNT; i < FRAMES; i++) begin
      fault_wait_fed(64'(FRAMES) * 64'(period) * 4, name);
      feed_wait_empty(2 * period);
      feed_pace(2, 64'(FRAMES) * 64'(period) * 8, feed_on, $sformatf("%s frame %0d", name, i));
      feed_frame(frames[i].h);
    end
    feed_wait_empty(4 * period);
    drain_records(64'(FRAMES) * 64'(period) * 8, count);
    consumer_stop();

    check_sequence(0, 0, count, list);
    reg_read(REG_CNT_DROP_CW, drops);
    reg_read(REG_CNT_DROP_BEAT, drop_beats);
    $display("%s: %0d records, %0d codewords dropped, %0d beats dropped", name, count, drops,
             drop_beats);
    check_eq(count + drops, FRAMES, "records and dropped codewords against the frames sent");
    check_eq(drop_beats, drops * codeword_beats(mode), "CNT_DROP_BEAT against CNT_DROP_CW");
    check(drops < ERASED_COUNT, "every all-erased codeword dropped");

    // records in frame order: the clean ones by their bytes, the erased ones by the model's
    // decisions, which are the same for every all-erased codeword
    next = 0;
    erased_records = 0;
    foreach (list[i]) begin
      string what;
      what = $sformatf("%s seq %0d", name, i);
      if (list[i].iters() == LIMIT) begin
        while (next < FRAMES && !(next >= ERASED_FIRST && next < ERASED_FIRST + ERASED_COUNT))
          next++;
        erased_records++;
      end else begin
        while (next < FRAMES && (next >= ERASED_FIRST && next < ERASED_FIRST + ERASED_COUNT))
          next++;
      end
      if (next >= FRAMES) begin
        fail($sformatf("%s: no frame left for ITERS %0d", what, list[i].iters()));
        break;
      end
      check_decoded(list[i], frames[next], job, i, $sformatf("%s (frame %0d)", what, next));
      fault_check_crc(list[i], frames[next], job, what);
      next++;
    end
    check_eq(erased_records + drops, ERASED_COUNT, "all-erased codewords reported or dropped");
    check(list.size() >= CLEAN_AFTER && list[$].flag(F_GOOD) && list[$ - 1].flag(F_GOOD),
          "clean codewords after the erased ones not good");
    reg_check(REG_CNT_WDOG_CW, 32'hFFFF_FFFF, 0, "CNT_WDOG");
    reg_check(REG_CNT_FAILED, 32'hFFFF_FFFF, erased_records, "CNT_FAILED");
    reg_check(REG_CNT_GOOD, 32'hFFFF_FFFF, count - erased_records, "CNT_GOOD");
    if (drops != 0)
      reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_DROP), 32'(1 << IRQ_DROP), "IRQ_STATUS.DROP");
    free_frames(frames);
  endtask

  // a double flip armed into the extrinsic memory while the old order's weak codeword and the
  // new order's first one decode side by side, and one into the channel store of the new order's
  // last codeword; which of the two decoding codewords takes the extrinsic flip is not specified,
  // so each of them is either the model's decode or stopped with ECC_DED
  task automatic test_fault_change();
    localparam int KB = 10;
    localparam int OLD_CLEAN = 0;
    localparam int OLD_WEAK = 1;
    localparam int NEW_FIRST = 2;
    localparam int NEW_CLEAN = 3;
    localparam int NEW_CHANNEL_DED = 4;
    localparam int FRAMES = 5;
    top_frame        frames[$];
    top_record       list  [$];
    job_t            jobs  [$];
    job_t            old_job;
    job_t            new_job;
    int              old_mode;
    int              old_rate;
    int              new_mode;
    int              new_rate;
    int              weak_ks;
    int              old_limit;
    int              stopped;
    int              good;
    int unsigned     count;
    longint unsigned commit_beat;
    logic     [31:0] data;
    old_mode = MODE_M16;
    old_rate = RATE_12;
    new_mode = MODE_M128;
    new_rate = RATE_23;
    weak_ks = 950;
    old_limit = 16;
    void'($value$plusargs("mode=%d", old_mode));
    void'($value$plusargs("rate=%d", old_rate));
    void'($value$plusargs("new_mode=%d", new_mode));
    void'($value$plusargs("new_rate=%d", new_rate));
    void'($value$plusargs("weak_ks=%d", weak_ks));
    void'($value$plusargs("old_limit=%d", old_limit));
    u_watchdog.set_limit(64'(FRAMES) * 64'(frame_beats(new_mode)) * 4 + 400_000);

    old_job = make_job(8'hD5, old_limit, 1, apz_m_nominal_scale(weak_ks, KB),
                       apz_m_nominal_erase(weak_ks), 2, old_mode, old_rate);
    new_job = make_job(8'hD6, 4, 1, apz_m_nominal_scale(ks_working(new_rate), kb_of(new_mode)),
                       apz_m_nominal_erase(ks_working(new_rate)), 3, new_mode, new_rate);
    for (int i = 0; i < FRAMES; i++) begin
      job_t job;
      job = (i < NEW_FIRST) ? old_job : new_job;
      jobs.push_back(job);
      frames.push_back(new_frame(seed * 100 + 90 + i, (i == OLD_WEAK) ? weak_ks : 0, KB,
                                 job.mode, job.rate));
    end
    clean_marker(frames[OLD_WEAK].h);
    foreach (frames[i]) frames[i].decode(jobs[i]);
    show_frames(frames);
    foreach (frames[i]) begin
      if (i == OLD_WEAK) check(frames[i].iters == old_limit, "input: weak codeword stops before the limit");
      else check(frames[i].iters == 1 && frames[i].crc, $sformatf(
                 "input: frame %0d not passing at iteration 1", i));
    end
    commit_beat = beats_through(frames, NEW_FIRST) + frames[NEW_CLEAN].shape.marker_beats +
        LOCK_LATENCY;

    axi_random(90, 5, 10);
    u_slot_source.gap_percent = 0;
    setup_ring(16);
    push_job(old_job);
    push_job(new_job);
    reg_write(REG_IRQ_STATUS, 32'h1FFF);
    reg_write(REG_CTRL, CTRL_ENABLE);
    fork
      ring_consumer();
    join_none
    start_consumer();
    foreach (frames[i]) feed_frame(frames[i].h);
    plan_frame_ends(frames, 0, FRAMES);
    feed_on = 1'b1;

    // both decoding once the new order's first codeword is committed at the marker after it
    wait_slot_beats(commit_beat, 64'(FRAMES) * 64'(frame_beats(new_mode)) * 2, "new order's commit");
    wait_cycles(inner_pass_cycles(new_mode) / 2);
    check_eq(records_valid(), 1, "records when the extrinsic flip is armed");
    $display("%0d: double flip armed into the extrinsic memory", cycle);
    reg_write(REG_INJ_CMD, INJ_EXTR | INJ_DOUBLE);

    wait_frame_end(NEW_CHANNEL_DED - 1);
    wait_cycles(frame_beats(new_mode) / 4);
    $display("%0d: double flip armed into the channel store", cycle);
    reg_write(REG_INJ_CMD, INJ_CHSTORE | INJ_DOUBLE);

    feed_wait_empty(64'(FRAMES) * 64'(frame_beats(new_mode)) * 2);
    drain_records(64'(FRAMES) * 64'(frame_beats(new_mode)) * 2, count);
    consumer_stop();
    check_sequence(0, 0, FRAMES, list);
    if (list.size() != FRAMES) return;

    stopped = 0;
    foreach (list[i]) begin
      string what;
      what = $sformatf("seq %0d (%s)", i, mode_name(frames[i].mode, frames[i].rate));
      if (i == NEW_CHANNEL_DED) begin
        check_stopped_job(list[i], frames[i], jobs[i], i, F_ECC_DED,
                          $sformatf("%s, double flip in the channel store", what));
        check(list[i].iters() == 0 && !list[i].flag(F_HAS_DATA), $sformatf(
              "%s: an iteration completed, or data", what));
      end else if ((i == OLD_WEAK || i == NEW_FIRST) && list[i].flag(F_ECC_DED)) begin
        check_stopped_job(list[i], frames[i], jobs[i], i, F_ECC_DED,
                          $sformatf("%s, double flip in the extrinsic memory", what));
        stopped++;
      end else begin
        check_decoded(list[i], frames[i], jobs[i], i, what);
      end
      fault_check_crc(list[i], frames[i], jobs[i], what);
    end
    check(stopped <= 1, "both codewords in flight stopped by one double flip");
    reg_read(REG_CNT_EXT_DED, data);
    $display("extrinsic flip: %0d codewords stopped, CNT_EXT_DED %0d", stopped, data);
    check(stopped == 0 || data != 0, "ECC_DED record without CNT_EXT_DED");
    check(data == 0 || stopped == 1, "CNT_EXT_DED without a codeword stopped");
    check(list[OLD_CLEAN].flag(F_GOOD) && list[NEW_CLEAN].flag(F_GOOD),
          "clean codewords of either job not good");

    good = 0;
    foreach (list[i]) if (list[i].flag(F_GOOD)) good++;
    reg_check(REG_CNT_GOOD, 32'hFFFF_FFFF, good, "CNT_GOOD");
    reg_check(REG_CNT_FAILED, 32'hFFFF_FFFF, FRAMES - good, "CNT_FAILED");
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, "CNT_DROP_CW");
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 2, "CNT_LOCK, one acquisition at each M");
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 0, "CNT_LOCK_LOSS at the change of M");
    reg_read(REG_CNT_CH_DED, data);
    check(data != 0, "CNT_CH_DED after the double flip in the channel store");
    free_frames(frames);
  endtask
