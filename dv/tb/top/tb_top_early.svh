  // cycles in which the input reached the listed beat counts, the counts in ascending order
  int              early_marks  [$];
  longint unsigned early_reached[$];

  always @(posedge clk)
    while (early_reached.size() < early_marks.size() &&
           slot_beats >= longint'(early_marks[early_reached.size()]))
      early_reached.push_back(cycle);

  // STATUS.SYNC and MARKER_BEAT reads of the APB log with their access phase in a window of
  // cycles, against one state and one marker
  function automatic void early_check_window(input longint unsigned from,
                                             input longint unsigned upto, input int state,
                                             input logic [31:0] marker_beat, input string what);
    int reads;
    reads = 0;
    foreach (apb_log[i]) begin
      if (apb_log[i].write || apb_log[i].cycle < from || apb_log[i].cycle > upto) continue;
      if (apb_log[i].addr == REG_STATUS) begin
        check_eq(apb_log[i].data[1:0], state, $sformatf(
                 "%s: STATUS.SYNC read %0d cycles into the window", what, apb_log[i].cycle - from));
      end else if (apb_log[i].addr == GAP_REG_MARKER_BEAT) begin
        check(apb_log[i].data == marker_beat, $sformatf(
              "%s: MARKER_BEAT 0x%05h read %0d cycles into the window, expected 0x%05h", what,
              apb_log[i].data, apb_log[i].cycle - from, marker_beat));
        reads++;
      end
    end
    check(reads > 0, $sformatf("testbench, %s: no MARKER_BEAT read in the window", what));
  endfunction

  // first STATUS.SYNC read of a state with its access phase after a cycle, or GAP_NEVER
  function automatic longint unsigned early_first_read(input longint unsigned after,
                                                       input int state);
    foreach (apb_log[i])
      if (!apb_log[i].write && apb_log[i].addr == REG_STATUS && apb_log[i].cycle > after &&
          int'(apb_log[i].data[1:0]) == state)
        return apb_log[i].cycle;
    return GAP_NEVER;
  endfunction

  // An early slip in LOCK at M = +order with LOSS_COUNT +loss. Frames 0 to 2 lock, and +early
  // beats, from the marker length to half a frame period, are taken out of the middle of frame
  // 2's codeword, so frame 3's marker completes its hit while that codeword fills at the old
  // position. With +copy=1 a copy of the marker lies in frame 2's codeword ahead of the cut, and
  // with +copy=2 one lies in frame 3's codeword behind its marker, still inside frame 2's
  // codeword at the old position. LOCK keeps the last of these hits, and the miss at frame 3's
  // expected position enters VERIFY at it with one loss counted, whatever LOSS_COUNT holds.
  // Frame 2's codeword is decoded as it was received and fails, frame 3's codeword is not taken,
  // and frames 4 to 6 are accepted in LOCK. Behind frame 3's marker lock comes at frame 4's
  // marker, within two frame periods of frame 3's first beat. Behind the copy, frame 4's marker
  // moves VERIFY and lock comes at frame 5's.
  task automatic test_early_slip();
    localparam int FRAMES = 7;
    top_frame               frames         [$];
    top_frame               expected       [$];
    int                     kinds          [$];
    top_record              list           [$];
    sync_beat_t             seen           [$];
    int                     first          [$];
    int                     acquired       [$];
    int                     missed         [$];
    int                     states         [$];
    bit                     optional       [$];
    int                     loss_states    [$];
    int                     lock_states    [$];
    int                     segment        [$];
    int                     status_at      [$];
    int                     loss_at        [$];
    int                     lock_at        [$];
    logic            [31:0] marker_expected[$];
    job_t                   job;
    int                     order;
    int                     mode;
    int                     early;
    int                     loss;
    int                     copy;
    int                     period;
    int                     marker;
    int                     codeword;
    int                     cut;
    int                     clean_start;
    int                     expected_at;
    int                     copy_frame;
    int                     copy_beat;
    int                     copy_at;
    int                     kept;
    int                     lock_frame;
    int unsigned            rises;
    int unsigned            count;
    longint unsigned        at;
    longint unsigned        start;
    longint unsigned        entered;
    longint unsigned        worst_clean;
    longint unsigned        worst_marker;
    longint                 from_marker;
    bit                     trace_ok;
    string                  what;
    string                  trace;

    order = 16;
    early = 0;
    loss = LOSS_COUNT;
    copy = 0;
    void'($value$plusargs("order=%d", order));
    void'($value$plusargs("early=%d", early));
    void'($value$plusargs("loss=%d", loss));
    void'($value$plusargs("copy=%d", copy));
    mode = verify_order_mode(order);
    period = frame_beats(mode);
    marker = marker_beats(mode);
    codeword = codeword_beats(mode);
    check(early >= marker && early <= period / 2, $sformatf(
          "testbench: %0d beats early outside the marker length (%0d) to half a frame period",
          early, marker));
    check(loss >= 1 && loss <= 4, $sformatf("testbench: LOSS_COUNT %0d outside 1 to 4", loss));
    check(copy >= 0 && copy <= 2, $sformatf("testbench: +copy=%0d", copy));
    what = $sformatf("M = %0d, %0d beats early, LOSS_COUNT %0d", order, early, loss);
    if (copy == 1) what = {what, ", a copy ahead of the marker"};
    if (copy == 2) what = {what, ", a copy behind the marker"};
    u_watchdog.set_limit(64'(12 * period) + 300_000);
    job = make_job(8'hD3, 4, 1, sync_scale(mode), 40, 0, mode);

    // frames 0 to 6, the beats taken out of the middle of frame 2's codeword
    cut = marker + (codeword - early) / 2;
    for (int f = 0; f < FRAMES; f++) frames.push_back(new_frame(seed * 100 + 50 + f, 0, 0, mode));
    copy_frame = 2;
    copy_beat = 0;
    if (copy == 1) begin
      copy_beat = marker + (cut - 2 * marker) / 2;
      check(copy_beat >= marker && copy_beat + marker <= cut, $sformatf(
            "testbench, %s: the copy not between frame 2's marker and the cut", what));
    end else if (copy == 2) begin
      copy_frame = 3;
      copy_beat = marker + (early - 2 * marker) / 2;
      check(copy_beat >= marker && copy_beat + marker <= early, $sformatf(
            "testbench, %s: the copy not inside frame 2's codeword at the old position", what));
    end
    if (copy != 0) gap_marker_copy(frames[copy_frame].h, copy_beat);
    flywheel_stream.delete();
    for (int f = 0; f < FRAMES; f++) begin
      first.push_back(flywheel_stream.size());
      if (f == 2) begin
        flywheel_feed(frames[f].h, 0, cut - 1);
        clean_start = flywheel_stream.size();
        flywheel_feed(frames[f].h, cut + early, period - 1);
      end else begin
        flywheel_feed(frames[f].h, 0, period - 1);
      end
    end
    expected_at = 3 * period;
    copy_at = first[copy_frame] + copy_beat;
    kept = (copy == 2) ? copy_at : first[3];
    lock_frame = (copy == 2) ? 5 : 4;
    check_eq(first[3], expected_at - early, "input: frame 3's marker");
    check(kept + marker <= expected_at, $sformatf(
          "input, %s: the kept hit completes after the last beat of frame 2's codeword", what));
    foreach (first[f]) acquired.push_back(first[f]);
    if (copy != 0) acquired.push_back(copy_at);
    missed.push_back(expected_at);
    if (copy == 2) missed.push_back(copy_at + period);
    verify_check_input(mode, acquired, missed);

    // records: frames 0 and 1, frame 2's codeword as the ingest took it, frames 4 to 6
    for (int b = first[2]; b < first[2] + period; b++) seen.push_back(flywheel_stream[b]);
    for (int f = 0; f < FRAMES; f++) begin
      if (f == 2) begin
        expected.push_back(sync_seen_frame(seed * 100 + 50 + f, mode, seen));
        kinds.push_back(SYNC_RECORD_SEEN);
      end else if (f != 3) begin
        expected.push_back(frames[f]);
        kinds.push_back(SYNC_RECORD_SENT);
      end
    end
    expected[2].decode(job);
    check(!expected[2].crc, $sformatf(
          "input, %s: frame 2's codeword as received passes its CRC in the model", what));

    // hits acted on: frames 0 to 2's markers, the kept hit at the miss, then frames 4 to 6
    for (int f = 0; f < 3; f++) marker_expected.push_back(gap_marker_beat(first[f]));
    marker_expected.push_back(gap_marker_beat(kept));
    for (int f = 4; f < FRAMES; f++) marker_expected.push_back(gap_marker_beat(first[f]));
    states = '{SYNC_STATE_SEARCH, SYNC_STATE_VERIFY, SYNC_STATE_LOCK, SYNC_STATE_VERIFY,
               SYNC_STATE_LOCK};
    optional = '{0, 0, 0, 0, 0};
    loss_states = '{0, 0, 0, 1, 1};
    lock_states = '{0, 0, 1, 1, 2};

    axi_random(100, 0, 0);
    u_slot_source.gap_percent = 0;
    setup_ring(16);
    set_sync(mode);
    reg_write(REG_SYNC_CFG, 32'(loss << 16));
    push_job(job);
    reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_LOCK));
    reg_write(REG_CTRL, CTRL_ENABLE);
    early_reached.delete();
    early_marks = '{first[2] + marker + 40, expected_at + marker / 2, first[4] + marker / 2};
    fork
      ring_consumer();
      verify_count_gaps(flywheel_stream.size());
    join_none
    start_consumer();
    flywheel_poll_start();
    feed_on = 1'b1;

    // LOCK at frame 1's marker, the interrupt cleared before frame 2
    gap_wait_beats(first[1] + marker + LOCK_LATENCY + 20, at, what);
    falsehit_check_lock(1, first[1], marker, $sformatf("%s, first lock", what));
    reg_write(REG_IRQ_STATUS, 32'h3FFF);
    reg_check(REG_STATUS, 32'h3, GAP_LOCK, $sformatf("%s: STATUS.SYNC after frame 1's marker",
                                                     what));
    check(slot_beats < first[2], $sformatf(
          "testbench, %s: frame 2 came before the interrupt was cleared", what));

    // LOCK at frame 2's marker
    gap_wait_beats(first[2] + marker + 40, at, what);
    reg_check(REG_STATUS, 32'h3, GAP_LOCK, $sformatf("%s: STATUS.SYNC after frame 2's marker",
                                                     what));
    reg_check(GAP_REG_MARKER_BEAT, 32'hFFFF_FFFF, gap_marker_beat(first[2]), $sformatf(
              "%s: MARKER_BEAT after frame 2's marker", what));
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 1, $sformatf("%s: CNT_LOCK after frame 2's marker",
                                                        what));
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 0, $sformatf(
              "%s: CNT_LOCK_LOSS after frame 2's marker", what));

    // VERIFY at the kept hit after the miss at frame 3's expected position
    gap_wait_beats(expected_at + marker + 40, at, what);
    reg_check(REG_STATUS, 32'h3, GAP_VERIFY, $sformatf(
              "%s: STATUS.SYNC after frame 3's expected position", what));
    reg_check(GAP_REG_MARKER_BEAT, 32'hFFFF_FFFF, gap_marker_beat(kept), $sformatf(
              "%s: MARKER_BEAT after frame 3's expected position (the kept hit)", what));
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 1, $sformatf(
              "%s: CNT_LOCK_LOSS after frame 3's expected position", what));
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 1, $sformatf(
              "%s: CNT_LOCK after frame 3's expected position", what));
    reg_check(REG_NEXT_SEQ, 32'hFFFF, 3, $sformatf(
              "%s: NEXT_SEQ after frame 3's expected position (frames 0 and 1, frame 2's codeword)",
              what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, $sformatf(
              "%s: CNT_DROP_CW after frame 3's expected position", what));
    reg_check(REG_IRQ_STATUS, 32'((1 << IRQ_LOCK) | (1 << IRQ_LOSS) | (1 << IRQ_DROP)),
              32'(1 << IRQ_LOSS), $sformatf("%s: IRQ_STATUS after frame 3's expected position",
                                             what));
    reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_LOSS));
    check(slot_beats < first[4], $sformatf(
          "testbench, %s: frame 4's marker came before the reads of VERIFY", what));

    // the lock interrupt after the slip
    rises = irq_rises;
    start = cycle;
    while (irq_rises == rises && cycle - start < 4 * period) @(posedge clk);
    check(irq_rises == rises + 1, $sformatf("%s: no lock after the slip", what));
    worst_clean = 0;
    worst_marker = 0;
    if (irq_rises == rises + 1) begin
      if (copy == 2) begin
        from_marker = longint'(irq_rise_beats) - longint'(first[3]);
        $display("%s: lock %0d beats (%0.3f frame periods) from the first beat of frame 3's marker",
                 what, from_marker, real'(from_marker) / period);
      end else begin
        sync_lock_bound(what, period, clean_start, first[3], worst_clean, worst_marker);
        sync_lock_summary($sformatf("after an early slip in LOCK (%s)", what), period,
                          worst_clean, worst_marker);
      end
    end
    falsehit_check_lock(2, first[lock_frame], marker, $sformatf("%s, lock after the slip", what));

    // LOCK, frame 4's codeword accepted in LOCK, or behind the copy committed at frame 5's marker
    gap_wait_beats(first[lock_frame] + marker + LOCK_LATENCY + 20, at, what);
    reg_check(REG_STATUS, 32'h3, GAP_LOCK, $sformatf("%s: STATUS.SYNC after the lock", what));
    reg_check(GAP_REG_MARKER_BEAT, 32'hFFFF_FFFF, gap_marker_beat(first[lock_frame]), $sformatf(
              "%s: MARKER_BEAT after the lock", what));
    reg_check(REG_NEXT_SEQ, 32'hFFFF, lock_frame, $sformatf("%s: NEXT_SEQ after the lock", what));
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 2, $sformatf("%s: CNT_LOCK after the lock", what));
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 1, $sformatf("%s: CNT_LOCK_LOSS after the lock",
                                                             what));
    reg_check(REG_IRQ_STATUS, 32'((1 << IRQ_LOCK) | (1 << IRQ_LOSS) | (1 << IRQ_DROP)),
              32'(1 << IRQ_LOCK), $sformatf("%s: IRQ_STATUS after the lock", what));

    gap_wait_beats(flywheel_stream.size(), at, what);
    drain_records(300_000, count);
    consumer_stop();
    flywheel_poll_stop();
    check_eq(verify_gaps, 0, $sformatf("testbench, %s: cycles without a beat inside the input",
                                       what));

    // STATUS.SYNC in order, and the counters read between its reads
    trace = verify_trace(states, optional, loss_states, lock_states, segment, status_at, loss_at,
                         lock_at, trace_ok);
    $display("%s: STATUS.SYNC %s", what, trace);
    check(trace_ok, $sformatf("%s: STATUS.SYNC went %s", what, trace));
    if (trace_ok) begin
      flywheel_check_counter(REG_CNT_LOCK_LOSS, segment, status_at, loss_at, "CNT_LOCK_LOSS");
      flywheel_check_counter(REG_CNT_LOCK, segment, status_at, lock_at, "CNT_LOCK");
    end
    flywheel_check_markers(marker_expected, what);

    // LOCK at frame 2's marker up to the check of frame 3's expected position, then VERIFY at the
    // kept hit from the first VERIFY read up to frame 4's marker
    check_eq(early_reached.size(), early_marks.size(), "testbench: input beats marked");
    if (early_reached.size() == early_marks.size()) begin
      early_check_window(early_reached[0], early_reached[1], SYNC_STATE_LOCK,
                         gap_marker_beat(first[2]), $sformatf(
                         "%s, from frame 2's marker to frame 3's expected position", what));
      entered = early_first_read(early_reached[1], SYNC_STATE_VERIFY);
      check(entered < early_reached[2], $sformatf(
            "%s: no VERIFY read between frame 3's expected position and frame 4's marker", what));
      if (entered < early_reached[2])
        early_check_window(entered + 1, early_reached[2], SYNC_STATE_VERIFY, gap_marker_beat(kept),
                           $sformatf("%s, in VERIFY up to frame 4's marker", what));
    end

    // one record for each accepted codeword, in order
    check_sequence(0, 0, kinds.size(), list);
    sync_check_records(list, kinds, expected, frames, job, what);
    if (list.size() == kinds.size()) begin
      check(!list[2].flag(F_GOOD) && list[2].flag(F_HAS_DATA) && !list[2].flag(SYNC_FLAG_LOST),
            $sformatf("%s: SEQ 2, frame 2's codeword, decoded and failed (FLAGS 0x%03h)", what,
                      list[2].flags()));
      foreach (list[i])
        if (i != 2)
          check_eq(match_frame(list[i], frames, 0), (i < 2) ? i : i + 1, $sformatf(
                   "%s: frame of the bytes of SEQ %0d", what, i));
    end
    reg_check(REG_NEXT_SEQ, 32'hFFFF, kinds.size(), $sformatf("%s: NEXT_SEQ at the end", what));
    reg_check(REG_CNT_RECORDS, 32'hFFFF_FFFF, kinds.size(), $sformatf("%s: CNT_RECORDS", what));
    reg_check(REG_CNT_GOOD, 32'hFFFF_FFFF, kinds.size() - 1, $sformatf("%s: CNT_GOOD", what));
    reg_check(REG_CNT_FAILED, 32'hFFFF_FFFF, 1, $sformatf("%s: CNT_FAILED", what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, $sformatf("%s: CNT_DROP_CW", what));
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 2, $sformatf("%s: CNT_LOCK at the end", what));
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 1, $sformatf("%s: CNT_LOCK_LOSS at the end", what));
    reg_check(REG_IRQ_STATUS, 32'((1 << IRQ_LOCK) | (1 << IRQ_LOSS) | (1 << IRQ_DROP)),
              32'(1 << IRQ_LOCK), $sformatf("%s: IRQ_STATUS at the end", what));
    reg_check(REG_STATUS, 32'h3, GAP_LOCK, $sformatf("%s: STATUS.SYNC at the end", what));
    free_frames(frames);
    apz_m_free(expected[2].h);
  endtask

  // Copies of the marker at a third and at two thirds of frame 2's codeword in LOCK, at M = +order
  // with LOSS_COUNT +loss (2 or more), each reaching ACQ_THR while the codeword fills, and frame
  // 3's marker at its expected position. The hit there keeps LOCK and drops the kept position, so
  // the copies cost nothing: no VERIFY, no loss, and MARKER_BEAT never at a copy. Frame 4's
  // marker is erased, so sync flywheels at the old position there and frame 5's marker returns
  // it to LOCK. Frames 0 to 5 are decoded as the model and good, frame 2 with the copies in it.
  task automatic test_early_false();
    localparam int FRAMES = 6;
    top_frame               frames         [$];
    top_frame               expected       [$];
    int                     kinds          [$];
    top_record              list           [$];
    int                     first          [$];
    int                     copies         [$];
    int                     acquired       [$];
    int                     missed         [$];
    int                     states         [$];
    bit                     optional       [$];
    int                     loss_states    [$];
    int                     lock_states    [$];
    int                     segment        [$];
    int                     status_at      [$];
    int                     loss_at        [$];
    int                     lock_at        [$];
    logic            [31:0] marker_expected[$];
    job_t                   job;
    int                     order;
    int                     mode;
    int                     loss;
    int                     period;
    int                     marker;
    int                     codeword;
    int unsigned            count;
    longint unsigned        at;
    bit                     trace_ok;
    string                  what;
    string                  trace;

    order = 16;
    loss = LOSS_COUNT;
    void'($value$plusargs("order=%d", order));
    void'($value$plusargs("loss=%d", loss));
    mode = verify_order_mode(order);
    check(loss >= 2 && loss <= 4, $sformatf("testbench: LOSS_COUNT %0d outside 2 to 4", loss));
    what = $sformatf("M = %0d, copies in a codeword in LOCK, LOSS_COUNT %0d", order, loss);
    period = frame_beats(mode);
    marker = marker_beats(mode);
    codeword = codeword_beats(mode);
    u_watchdog.set_limit(64'(12 * period) + 300_000);
    job = make_job(8'hD5, 4, 1, sync_scale(mode), 40, 0, mode);

    // frames back to back, the copies in frame 2's codeword and frame 4's marker erased
    copies = '{marker + codeword / 3, marker + 2 * codeword / 3};
    for (int f = 0; f < FRAMES; f++) frames.push_back(new_frame(seed * 100 + 60 + f, 0, 0, mode));
    foreach (copies[i]) gap_marker_copy(frames[2].h, copies[i]);
    erase_beats(frames[4].h, 0, marker - 1);
    frames[2].decode(job);
    check(frames[2].crc, $sformatf("input, %s: frame 2's codeword with the copies fails its CRC",
                                   what));
    flywheel_stream.delete();
    for (int f = 0; f < FRAMES; f++) begin
      first.push_back(flywheel_stream.size());
      flywheel_feed(frames[f].h, 0, period - 1);
    end
    foreach (first[f]) if (f != 4) acquired.push_back(first[f]);
    foreach (copies[i]) acquired.push_back(first[2] + copies[i]);
    missed.push_back(first[4]);
    verify_check_input(mode, acquired, missed);

    // records: frames 0 to 5; hits acted on: the markers but frame 4's
    foreach (frames[f]) begin
      expected.push_back(frames[f]);
      kinds.push_back(SYNC_RECORD_SENT);
      if (f != 4) marker_expected.push_back(gap_marker_beat(first[f]));
    end
    states = '{SYNC_STATE_SEARCH, SYNC_STATE_VERIFY, SYNC_STATE_LOCK, SYNC_STATE_FLYWHEEL,
               SYNC_STATE_LOCK};
    optional = '{0, 0, 0, 0, 0};
    loss_states = '{0, 0, 0, 0, 0};
    lock_states = '{0, 0, 1, 1, 1};

    axi_random(100, 0, 0);
    u_slot_source.gap_percent = 0;
    setup_ring(16);
    set_sync(mode);
    reg_write(REG_SYNC_CFG, 32'(loss << 16));
    push_job(job);
    reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_LOCK));
    reg_write(REG_CTRL, CTRL_ENABLE);
    early_reached.delete();
    early_marks = '{first[2] + marker + 40, first[3] + marker / 2};
    fork
      ring_consumer();
      verify_count_gaps(flywheel_stream.size());
    join_none
    start_consumer();
    flywheel_poll_start();
    feed_on = 1'b1;

    // LOCK at frame 1's marker, the interrupt cleared before frame 2
    gap_wait_beats(first[1] + marker + LOCK_LATENCY + 20, at, what);
    falsehit_check_lock(1, first[1], marker, what);
    reg_write(REG_IRQ_STATUS, 32'h3FFF);
    check(slot_beats < first[2], $sformatf(
          "testbench, %s: frame 2 came before the interrupt was cleared", what));

    // still LOCK at frame 3's marker, with nothing counted
    gap_wait_beats(first[3] + marker + LOCK_LATENCY + 20, at, what);
    reg_check(REG_STATUS, 32'h3, GAP_LOCK, $sformatf("%s: STATUS.SYNC after frame 3's marker",
                                                     what));
    reg_check(GAP_REG_MARKER_BEAT, 32'hFFFF_FFFF, gap_marker_beat(first[3]), $sformatf(
              "%s: MARKER_BEAT after frame 3's marker", what));
    reg_check(REG_NEXT_SEQ, 32'hFFFF, 4, $sformatf("%s: NEXT_SEQ after frame 3's marker", what));
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 0, $sformatf(
              "%s: CNT_LOCK_LOSS after frame 3's marker", what));
    reg_check(REG_IRQ_STATUS, 32'((1 << IRQ_LOCK) | (1 << IRQ_LOSS) | (1 << IRQ_DROP)), 0,
              $sformatf("%s: IRQ_STATUS after frame 3's marker", what));

    // FLYWHEEL at frame 4's erased marker, then LOCK again at frame 5's
    gap_wait_beats(first[4] + marker + 40, at, what);
    reg_check(REG_STATUS, 32'h3, GAP_FLYWHEEL, $sformatf(
              "%s: STATUS.SYNC after frame 4's erased marker", what));
    reg_check(GAP_REG_MARKER_BEAT, 32'hFFFF_FFFF, gap_marker_beat(first[3]), $sformatf(
              "%s: MARKER_BEAT after frame 4's erased marker", what));
    gap_wait_beats(first[5] + marker + 40, at, what);
    reg_check(REG_STATUS, 32'h3, GAP_LOCK, $sformatf("%s: STATUS.SYNC after frame 5's marker",
                                                     what));

    gap_wait_beats(flywheel_stream.size(), at, what);
    drain_records(300_000, count);
    consumer_stop();
    flywheel_poll_stop();
    check_eq(verify_gaps, 0, $sformatf("testbench, %s: cycles without a beat inside the input",
                                       what));
    check_eq(irq_rises, 1, $sformatf("%s: lock interrupts", what));

    trace = verify_trace(states, optional, loss_states, lock_states, segment, status_at, loss_at,
                         lock_at, trace_ok);
    $display("%s: STATUS.SYNC %s", what, trace);
    check(trace_ok, $sformatf("%s: STATUS.SYNC went %s", what, trace));
    if (trace_ok) begin
      flywheel_check_counter(REG_CNT_LOCK_LOSS, segment, status_at, loss_at, "CNT_LOCK_LOSS");
      flywheel_check_counter(REG_CNT_LOCK, segment, status_at, lock_at, "CNT_LOCK");
    end
    flywheel_check_markers(marker_expected, what);
    check_eq(early_reached.size(), early_marks.size(), "testbench: input beats marked");
    if (early_reached.size() == early_marks.size())
      early_check_window(early_reached[0], early_reached[1], SYNC_STATE_LOCK,
                         gap_marker_beat(first[2]), $sformatf(
                         "%s, from frame 2's marker to frame 3's marker", what));

    check_sequence(0, 0, kinds.size(), list);
    sync_check_records(list, kinds, expected, frames, job, what);
    foreach (list[i])
      check_eq(match_frame(list[i], frames, 0), i, $sformatf("%s: frame of the bytes of SEQ %0d",
                                                             what, i));
    reg_check(REG_NEXT_SEQ, 32'hFFFF, kinds.size(), $sformatf("%s: NEXT_SEQ at the end", what));
    reg_check(REG_CNT_RECORDS, 32'hFFFF_FFFF, kinds.size(), $sformatf("%s: CNT_RECORDS", what));
    reg_check(REG_CNT_GOOD, 32'hFFFF_FFFF, kinds.size(), $sformatf("%s: CNT_GOOD", what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, $sformatf("%s: CNT_DROP_CW", what));
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 1, $sformatf("%s: CNT_LOCK at the end", what));
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 0, $sformatf("%s: CNT_LOCK_LOSS at the end", what));
    reg_check(REG_IRQ_STATUS, 32'((1 << IRQ_LOCK) | (1 << IRQ_LOSS) | (1 << IRQ_DROP)), 0,
              $sformatf("%s: IRQ_STATUS at the end", what));
    reg_check(REG_STATUS, 32'h3, GAP_LOCK, $sformatf("%s: STATUS.SYNC at the end", what));
    free_frames(frames);
  endtask
