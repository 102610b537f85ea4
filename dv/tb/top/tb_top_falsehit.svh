  // erases the first pulses of a frame's marker, so that exactly LOCK_THR are left
  function automatic void falsehit_weaken(input int h, input int mode);
    int symbol_beats;
    symbol_beats = marker_beats(mode) / MARKER_SYMS;
    for (int j = 0; j < MARKER_SYMS - lock_threshold(mode); j++) begin
      int slot;
      int beat;
      slot = apz_m_marker_slot(mode + 4, j);
      beat = j * symbol_beats + slot / LANES;
      apz_m_set_rx(h, beat, slot % LANES, apz_m_rx_count(h, beat, slot % LANES), 1);
    end
  endfunction

  // the acquisition and miss rules of the input, and the checks that must hit at LOCK_THR; a
  // weakened marker must also stay below ACQ_THR
  function automatic void falsehit_check_input(input int mode, ref int acquired[$],
                                               ref int locked[$], ref int missed[$],
                                               input bit weakened);
    verify_check_input(mode, acquired, missed);
    foreach (locked[i]) begin
      int hits;
      hits = sync_hits(flywheel_stream, locked[i], mode);
      if (weakened)
        check_eq(hits, lock_threshold(mode), $sformatf(
                 "input: weakened marker at beat %0d against the lock threshold", locked[i]));
      else
        check(hits >= lock_threshold(mode), $sformatf(
              "input: marker at beat %0d below the lock threshold (%0d)", locked[i], hits));
    end
  endfunction

  // the lock interrupts so far, the last one from the end of a marker within LOCK_LATENCY
  function automatic void falsehit_check_lock(input int rises, input int first, input int marker,
                                              input string what);
    check_eq(irq_rises, rises, $sformatf("%s: lock interrupts", what));
    check(irq_rise_beats >= first + marker && irq_rise_beats <= first + marker + LOCK_LATENCY,
          $sformatf("%s: lock at beat %0d, expected %0d to %0d (the marker at beat %0d)", what,
                    irq_rise_beats, first + marker, first + marker + LOCK_LATENCY, first));
  endfunction

  // A false hit in VERIFY while the position it checks is true, at M = +order. Frame 0's marker
  // enters VERIFY from SEARCH, and a copy of the marker a third into frame 0's codeword moves
  // VERIFY to it. With +copies=2 a second copy 48 beats ahead of frame 1's marker comes while the
  // old check beat is pending and must not move VERIFY. Frame 1's marker at the old check beat
  // locks there, with +weak at exactly LOCK_THR. Frame 0's codeword and the codeword of the copy
  // are discarded, and frames 1 to 3 are accepted.
  task automatic test_falsehit_verify();
    localparam int FRAMES = 4;
    top_frame               frames         [$];
    top_frame               expected       [$];
    int                     kinds          [$];
    top_record              list           [$];
    int                     first          [$];
    int                     copy           [$];
    int                     acquired       [$];
    int                     locked         [$];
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
    int                     copies;
    bit                     weakened;
    int                     period;
    int                     marker;
    int                     codeword;
    int unsigned            count;
    longint unsigned        at;
    bit                     trace_ok;
    string                  what;
    string                  trace;

    order = 16;
    copies = 1;
    void'($value$plusargs("order=%d", order));
    void'($value$plusargs("copies=%d", copies));
    weakened = $test$plusargs("weak");
    mode = verify_order_mode(order);
    check(copies == 1 || copies == 2, $sformatf("testbench: %0d copies", copies));
    what = $sformatf("M = %0d, copies in frame 0's codeword: %0d", order, copies);
    if (weakened) what = {what, ", frame 1's marker weakened"};
    period = frame_beats(mode);
    marker = marker_beats(mode);
    codeword = codeword_beats(mode);
    u_watchdog.set_limit(64'(12 * period) + 300_000);
    job = make_job(8'hB3, 8, 1, sync_scale(mode), 40, 0, mode);

    // frames back to back, the copies planted in frame 0's codeword
    copy.push_back(marker + codeword / 3);
    if (copies == 2) copy.push_back(period - marker - 48);
    for (int f = 0; f < FRAMES; f++) frames.push_back(new_frame(seed * 100 + 80 + f, 0, 0, mode));
    foreach (copy[i]) gap_marker_copy(frames[0].h, copy[i]);
    if (weakened) falsehit_weaken(frames[1].h, mode);
    flywheel_stream.delete();
    for (int f = 0; f < FRAMES; f++) begin
      first.push_back(flywheel_stream.size());
      flywheel_feed(frames[f].h, 0, period - 1);
    end
    if (copies == 2)
      check(copy[1] > copy[0] + marker && copy[1] + marker < first[1], $sformatf(
            "testbench, %s: the second copy not between the first and frame 1's marker", what));
    foreach (first[f]) if (f != 1 || !weakened) acquired.push_back(first[f]);
    foreach (copy[i]) acquired.push_back(copy[i]);
    locked.push_back(first[1]);
    falsehit_check_input(mode, acquired, locked, missed, weakened);

    // records: frames 1 to 3; hits acted on: frame 0's marker, the first copy, then the markers
    for (int f = 1; f < FRAMES; f++) begin
      expected.push_back(frames[f]);
      kinds.push_back(SYNC_RECORD_SENT);
    end
    marker_expected.push_back(gap_marker_beat(first[0]));
    if (!invert) marker_expected.push_back(gap_marker_beat(copy[0]));
    for (int f = 1; f < FRAMES; f++) marker_expected.push_back(gap_marker_beat(first[f]));
    states = '{SYNC_STATE_SEARCH, SYNC_STATE_VERIFY, SYNC_STATE_LOCK};
    optional = '{0, 0, 0};
    loss_states = '{0, 0, 0};
    lock_states = '{0, 0, 1};

    axi_random(100, 0, 0);
    u_slot_source.gap_percent = 0;
    setup_ring(16);
    set_sync(mode);
    push_job(job);
    reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_LOCK));
    reg_write(REG_CTRL, CTRL_ENABLE);
    fork
      ring_consumer();
      verify_count_gaps(flywheel_stream.size());
    join_none
    start_consumer();
    flywheel_poll_start();
    feed_on = 1'b1;

    // VERIFY at frame 0's marker
    gap_wait_beats(first[0] + marker + 40, at, what);
    reg_check(REG_STATUS, 32'h3, GAP_VERIFY, $sformatf("%s: STATUS.SYNC after frame 0's marker",
                                                       what));
    reg_check(GAP_REG_MARKER_BEAT, 32'hFFFF_FFFF, gap_marker_beat(first[0]), $sformatf(
              "%s: MARKER_BEAT after frame 0's marker", what));

    // VERIFY moved to the first copy, and a second copy leaves it there
    foreach (copy[i]) begin
      gap_wait_beats(copy[i] + marker + 16, at, what);
      reg_check(REG_STATUS, 32'h3, GAP_VERIFY, $sformatf("%s: STATUS.SYNC after copy %0d", what,
                                                         i));
      reg_check(GAP_REG_MARKER_BEAT, 32'hFFFF_FFFF, gap_marker_beat(copy[0]), $sformatf(
                "%s: MARKER_BEAT after copy %0d", what, i));
      reg_check(REG_NEXT_SEQ, 32'hFFFF, 0, $sformatf("%s: NEXT_SEQ after copy %0d", what, i));
      reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 0, $sformatf("%s: CNT_LOCK after copy %0d", what, i));
      check(slot_beats < first[1], $sformatf(
            "testbench, %s: frame 1's marker came before the reads after copy %0d", what, i));
    end
    check_eq(irq_rises, 0, $sformatf("%s: lock interrupts ahead of frame 1's marker", what));

    // LOCK at frame 1's marker as without the copy, frame 1's codeword accepted as SEQ 0
    gap_wait_beats(first[1] + marker + LOCK_LATENCY + 20, at, what);
    falsehit_check_lock(1, first[1], marker, what);
    reg_check(REG_STATUS, 32'h3, GAP_LOCK, $sformatf("%s: STATUS.SYNC after frame 1's marker",
                                                     what));
    reg_check(GAP_REG_MARKER_BEAT, 32'hFFFF_FFFF, gap_marker_beat(first[1]), $sformatf(
              "%s: MARKER_BEAT after frame 1's marker", what));
    reg_check(REG_NEXT_SEQ, 32'hFFFF, 1, $sformatf("%s: NEXT_SEQ after frame 1's marker", what));
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 1, $sformatf("%s: CNT_LOCK after frame 1's marker",
                                                        what));
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 0, $sformatf(
              "%s: CNT_LOCK_LOSS after frame 1's marker", what));
    reg_check(REG_IRQ_STATUS, 32'((1 << IRQ_LOCK) | (1 << IRQ_LOSS) | (1 << IRQ_DROP)),
              32'(1 << IRQ_LOCK), $sformatf("%s: IRQ_STATUS after frame 1's marker", what));

    gap_wait_beats(flywheel_stream.size(), at, what);
    drain_records(300_000, count);
    consumer_stop();
    flywheel_poll_stop();
    check_eq(verify_gaps, 0, $sformatf("testbench, %s: cycles without a beat inside the input",
                                       what));

    trace = verify_trace(states, optional, loss_states, lock_states, segment, status_at, loss_at,
                         lock_at, trace_ok);
    $display("%s: STATUS.SYNC %s", what, trace);
    check(trace_ok, $sformatf("%s: STATUS.SYNC went %s", what, trace));
    if (trace_ok) begin
      flywheel_check_counter(REG_CNT_LOCK_LOSS, segment, status_at, loss_at, "CNT_LOCK_LOSS");
      flywheel_check_counter(REG_CNT_LOCK, segment, status_at, lock_at, "CNT_LOCK");
    end
    flywheel_check_markers(marker_expected, what);

    check_sequence(0, 0, kinds.size(), list);
    sync_check_records(list, kinds, expected, frames, job, what);
    foreach (list[i])
      check_eq(match_frame(list[i], frames, 0), i + 1, $sformatf(
               "%s: frame of the bytes of SEQ %0d", what, i));
    reg_check(REG_NEXT_SEQ, 32'hFFFF, kinds.size(), $sformatf("%s: NEXT_SEQ at the end", what));
    reg_check(REG_CNT_RECORDS, 32'hFFFF_FFFF, kinds.size(), $sformatf("%s: CNT_RECORDS", what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, $sformatf("%s: CNT_DROP_CW", what));
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 1, $sformatf("%s: CNT_LOCK at the end", what));
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 0, $sformatf("%s: CNT_LOCK_LOSS at the end", what));
    reg_check(REG_IRQ_STATUS, 32'((1 << IRQ_LOCK) | (1 << IRQ_LOSS) | (1 << IRQ_DROP)),
              32'(1 << IRQ_LOCK), $sformatf("%s: IRQ_STATUS at the end", what));
    reg_check(REG_STATUS, 32'h3, GAP_LOCK, $sformatf("%s: STATUS.SYNC at the end", what));
    free_frames(frames);
  endtask

  // A false hit in VERIFY while the position it checks is false as well, at M = +order. The input
  // starts with the codeword beats of two spare frames, which carry no marker. A copy of the
  // marker an eighth into them enters VERIFY from SEARCH, and a second copy half a codeword later
  // moves VERIFY. The old check beat and the check one frame period after the second copy both
  // miss, so sync searches again and acquires on frames 0 to 3, which follow an eighth of a frame
  // period later. No loss is counted, and lock comes at the end of frame 1's marker.
  task automatic test_falsehit_false();
    localparam int FRAMES = 4;
    top_frame               frames         [$];
    top_frame               spare          [$];
    top_frame               expected       [$];
    int                     kinds          [$];
    top_record              list           [$];
    int                     first          [$];
    int                     acquired       [$];
    int                     locked         [$];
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
    int                     period;
    int                     marker;
    int                     codeword;
    int                     entered;
    int                     moved;
    int                     filler;
    int unsigned            count;
    longint unsigned        at;
    longint unsigned        worst_clean;
    longint unsigned        worst_marker;
    bit                     trace_ok;
    string                  what;
    string                  trace;

    order = 16;
    void'($value$plusargs("order=%d", order));
    mode = verify_order_mode(order);
    what = $sformatf("M = %0d, VERIFY entered and moved by copies", order);
    period = frame_beats(mode);
    marker = marker_beats(mode);
    codeword = codeword_beats(mode);
    u_watchdog.set_limit(64'(12 * period) + 300_000);
    job = make_job(8'hB5, 8, 1, sync_scale(mode), 40, 0, mode);

    // stream positions of the two copies and of frame 0's marker
    entered = codeword / 8;
    moved = entered + codeword / 2;
    filler = moved + period + marker + period / 8;
    check(moved + marker <= codeword && filler - codeword <= codeword, $sformatf(
          "testbench, %s: copies or filler outside the spare codewords", what));

    for (int i = 0; i < 2; i++) spare.push_back(new_frame(seed * 100 + 90 + i, 0, 0, mode));
    gap_marker_copy(spare[0].h, marker + entered);
    gap_marker_copy(spare[0].h, marker + moved);
    for (int f = 0; f < FRAMES; f++) frames.push_back(new_frame(seed * 100 + 92 + f, 0, 0, mode));
    flywheel_stream.delete();
    flywheel_feed(spare[0].h, marker, period - 1);
    flywheel_feed(spare[1].h, marker, marker + filler - codeword - 1);
    for (int f = 0; f < FRAMES; f++) begin
      first.push_back(flywheel_stream.size());
      flywheel_feed(frames[f].h, 0, period - 1);
    end
    check_eq(first[0], filler, "input: frame 0's marker");
    acquired = '{entered, moved};
    foreach (first[f]) acquired.push_back(first[f]);
    locked.push_back(first[1]);
    missed = '{entered + period, moved + period};
    falsehit_check_input(mode, acquired, locked, missed, 1'b0);

    // records: frames 0 to 3; hits acted on: both copies and every marker
    foreach (frames[f]) begin
      expected.push_back(frames[f]);
      kinds.push_back(SYNC_RECORD_SENT);
    end
    marker_expected = '{gap_marker_beat(entered), gap_marker_beat(moved)};
    foreach (first[f]) marker_expected.push_back(gap_marker_beat(first[f]));
    states = '{SYNC_STATE_SEARCH, SYNC_STATE_VERIFY, SYNC_STATE_SEARCH, SYNC_STATE_VERIFY,
               SYNC_STATE_LOCK};
    optional = '{0, 0, 0, 0, 0};
    loss_states = '{0, 0, 0, 0, 0};
    lock_states = '{0, 0, 0, 0, 1};
    if (invert) loss_states = '{0, 0, 1, 1, 1};

    axi_random(100, 0, 0);
    u_slot_source.gap_percent = 0;
    setup_ring(16);
    set_sync(mode);
    push_job(job);
    reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_LOCK));
    reg_write(REG_CTRL, CTRL_ENABLE);
    fork
      ring_consumer();
      verify_count_gaps(flywheel_stream.size());
    join_none
    start_consumer();
    flywheel_poll_start();
    feed_on = 1'b1;

    // VERIFY at the first copy, moved to the second
    gap_wait_beats(entered + marker + 40, at, what);
    reg_check(REG_STATUS, 32'h3, GAP_VERIFY, $sformatf("%s: STATUS.SYNC after the first copy",
                                                       what));
    reg_check(GAP_REG_MARKER_BEAT, 32'hFFFF_FFFF, gap_marker_beat(entered), $sformatf(
              "%s: MARKER_BEAT after the first copy", what));
    gap_wait_beats(moved + marker + 40, at, what);
    reg_check(REG_STATUS, 32'h3, GAP_VERIFY, $sformatf("%s: STATUS.SYNC after the second copy",
                                                       what));
    reg_check(GAP_REG_MARKER_BEAT, 32'hFFFF_FFFF, gap_marker_beat(moved), $sformatf(
              "%s: MARKER_BEAT after the second copy", what));

    // the old check beat misses and VERIFY stays at the second copy
    gap_wait_beats(entered + period + marker + 40, at, what);
    reg_check(REG_STATUS, 32'h3, GAP_VERIFY, $sformatf("%s: STATUS.SYNC after the old check beat",
                                                       what));
    reg_check(GAP_REG_MARKER_BEAT, 32'hFFFF_FFFF, gap_marker_beat(moved), $sformatf(
              "%s: MARKER_BEAT after the old check beat", what));
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 0, $sformatf(
              "%s: CNT_LOCK_LOSS after the old check beat", what));
    check(slot_beats < moved + period, $sformatf(
          "testbench, %s: the second copy's check came before the reads", what));

    // its own check misses as well, and sync searches
    gap_wait_beats(moved + period + marker + 40, at, what);
    reg_check(REG_STATUS, 32'h3, GAP_SEARCH, $sformatf(
              "%s: STATUS.SYNC after the second copy's check", what));
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 0, $sformatf(
              "%s: CNT_LOCK_LOSS after the second copy's check", what));
    reg_check(REG_NEXT_SEQ, 32'hFFFF, 0, $sformatf("%s: NEXT_SEQ after the second copy's check",
                                                   what));
    reg_check(REG_IRQ_STATUS, 32'((1 << IRQ_LOCK) | (1 << IRQ_LOSS) | (1 << IRQ_DROP)), 0,
              $sformatf("%s: IRQ_STATUS after the second copy's check", what));
    check(slot_beats < first[0], $sformatf(
          "testbench, %s: frame 0's marker came before the reads of SEARCH", what));

    // acquisition on frame 0, lock at the end of frame 1's marker
    gap_wait_beats(first[1] + marker + LOCK_LATENCY + 20, at, what);
    falsehit_check_lock(1, first[1], marker, what);
    worst_clean = 0;
    worst_marker = 0;
    sync_lock_bound(what, period, first[0], first[0], worst_clean, worst_marker);
    reg_check(REG_STATUS, 32'h3, GAP_LOCK, $sformatf("%s: STATUS.SYNC after frame 1's marker",
                                                     what));
    reg_check(REG_NEXT_SEQ, 32'hFFFF, 2, $sformatf("%s: NEXT_SEQ after frame 1's marker", what));
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 1, $sformatf("%s: CNT_LOCK after frame 1's marker",
                                                        what));

    gap_wait_beats(flywheel_stream.size(), at, what);
    drain_records(300_000, count);
    consumer_stop();
    flywheel_poll_stop();
    check_eq(verify_gaps, 0, $sformatf("testbench, %s: cycles without a beat inside the input",
                                       what));

    trace = verify_trace(states, optional, loss_states, lock_states, segment, status_at, loss_at,
                         lock_at, trace_ok);
    $display("%s: STATUS.SYNC %s", what, trace);
    check(trace_ok, $sformatf("%s: STATUS.SYNC went %s", what, trace));
    if (trace_ok) begin
      flywheel_check_counter(REG_CNT_LOCK_LOSS, segment, status_at, loss_at, "CNT_LOCK_LOSS");
      flywheel_check_counter(REG_CNT_LOCK, segment, status_at, lock_at, "CNT_LOCK");
    end
    flywheel_check_markers(marker_expected, what);

    check_sequence(0, 0, kinds.size(), list);
    sync_check_records(list, kinds, expected, frames, job, what);
    foreach (list[i])
      check_eq(match_frame(list[i], frames, 0), i, $sformatf("%s: frame of the bytes of SEQ %0d",
                                                             what, i));
    reg_check(REG_NEXT_SEQ, 32'hFFFF, kinds.size(), $sformatf("%s: NEXT_SEQ at the end", what));
    reg_check(REG_CNT_RECORDS, 32'hFFFF_FFFF, kinds.size(), $sformatf("%s: CNT_RECORDS", what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, $sformatf("%s: CNT_DROP_CW", what));
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 1, $sformatf("%s: CNT_LOCK at the end", what));
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 0, $sformatf("%s: CNT_LOCK_LOSS at the end", what));
    reg_check(REG_IRQ_STATUS, 32'((1 << IRQ_LOCK) | (1 << IRQ_LOSS) | (1 << IRQ_DROP)),
              32'(1 << IRQ_LOCK), $sformatf("%s: IRQ_STATUS at the end", what));
    reg_check(REG_STATUS, 32'h3, GAP_LOCK, $sformatf("%s: STATUS.SYNC at the end", what));
    free_frames(frames);
    free_frames(spare);
  endtask

  // A move of a VERIFY entered from FLYWHEEL, at M = +order. Frames 0 and 1 lock, and 24 silent
  // beats ahead of frame 2 make a late slip, which sync follows from FLYWHEEL into VERIFY at frame
  // 2's marker with one loss counted. A copy of the marker a third into frame 2's codeword moves
  // VERIFY, and frame 3's marker at the old check beat (with +weak at exactly LOCK_THR) locks
  // there with a lock counted and no further loss. With +busy the job has a limit of 16 and early
  // stopping off, so codewords 0 and 1 hold two buffers for the whole input. Frame 2's and the
  // copy's provisional codewords then take the third buffer in turn and give it back at once,
  // frame 3's codeword is stored, and frames 4 and 5 find every buffer held and are dropped.
  task automatic test_falsehit_flywheel();
    localparam int SLIP = 24;
    top_frame               frames         [$];
    top_frame               expected       [$];
    int                     kinds          [$];
    top_record              list           [$];
    int                     first          [$];
    int                     acquired       [$];
    int                     locked         [$];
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
    int                     count_frames;
    int                     kept;
    bit                     busy;
    bit                     weakened;
    int                     period;
    int                     marker;
    int                     codeword;
    int                     copy;
    int                     good;
    int                     dropped;
    int unsigned            count;
    longint unsigned        at;
    bit                     trace_ok;
    string                  what;
    string                  trace;

    order = 16;
    void'($value$plusargs("order=%d", order));
    busy = $test$plusargs("busy");
    weakened = $test$plusargs("weak");
    mode = verify_order_mode(order);
    what = $sformatf("M = %0d, copy in the provisional codeword after a slip", order);
    if (busy) what = {what, ", two codewords decoding"};
    if (weakened) what = {what, ", frame 3's marker weakened"};
    period = frame_beats(mode);
    marker = marker_beats(mode);
    codeword = codeword_beats(mode);
    u_watchdog.set_limit(64'(12 * period) + 400_000);
    count_frames = busy ? 6 : 5;
    kept = busy ? 4 : count_frames;
    if (busy) job = make_job(8'hB9, 16, 0, sync_scale(mode), 40, 0, mode);
    else job = make_job(8'hB7, 8, 1, sync_scale(mode), 40, 0, mode);

    // frames 0 and 1, the slip, frame 2 with the copy in its codeword, then frames 3 and up
    for (int f = 0; f < count_frames; f++) begin
      frames.push_back(new_frame(seed * 100 + 60 + f, 0, 0, mode));
      if (busy) begin
        frames[f].decode(job);
        check(frames[f].crc, $sformatf("input: clean frame %0d fails its CRC in the model", f));
      end
    end
    gap_marker_copy(frames[2].h, marker + codeword / 3);
    if (weakened) falsehit_weaken(frames[3].h, mode);
    flywheel_stream.delete();
    for (int f = 0; f < count_frames; f++) begin
      if (f == 2) flywheel_silence(SLIP);
      first.push_back(flywheel_stream.size());
      flywheel_feed(frames[f].h, 0, period - 1);
    end
    copy = first[2] + marker + codeword / 3;
    foreach (first[f]) if (f != 3 || !weakened) acquired.push_back(first[f]);
    acquired.push_back(copy);
    locked.push_back(first[3]);
    missed.push_back(2 * period);
    check_eq(first[3], first[2] + period, "input: frame 3's marker at the old check beat");
    falsehit_check_input(mode, acquired, locked, missed, weakened);

    // records: frames 0 and 1, the codeword that FLYWHEEL started at the old position, then
    // frames 3 and up as far as they are kept; hits acted on: every marker and the copy
    for (int f = 0; f < kept; f++) begin
      if (f == 2) begin
        expected.push_back(null);
        kinds.push_back(SYNC_RECORD_LOST);
        continue;
      end
      expected.push_back(frames[f]);
      kinds.push_back(SYNC_RECORD_SENT);
    end
    for (int f = 0; f < count_frames; f++) begin
      marker_expected.push_back(gap_marker_beat(first[f]));
      if (f == 2) marker_expected.push_back(gap_marker_beat(copy));
    end
    states = '{SYNC_STATE_SEARCH, SYNC_STATE_VERIFY, SYNC_STATE_LOCK, SYNC_STATE_FLYWHEEL,
               SYNC_STATE_VERIFY, SYNC_STATE_LOCK};
    optional = '{0, 0, 0, SLIP < 16, 0, 0};
    loss_states = '{0, 0, 0, 0, 1, 1};
    lock_states = '{0, 0, 1, 1, 1, 2};
    if (invert && !busy) lock_states[5] = 1;
    dropped = busy ? count_frames - kept : 0;

    axi_random(100, 0, 0);
    u_slot_source.gap_percent = 0;
    setup_ring(16);
    if (busy) begin
      reg_check(REG_SYNC_ACQ, 32'hFFFF_FFFF, SYNC_ACQ_RESET, "SYNC_ACQ at its reset value");
      reg_check(REG_SYNC_LOCK, 32'hFFFF_FFFF, SYNC_LOCK_RESET, "SYNC_LOCK at its reset value");
      reg_check(REG_SYNC_CFG, 32'hFFFF_FFFF, SYNC_CFG_RESET, "SYNC_CFG at its reset value");
    end else begin
      set_sync(mode);
    end
    push_job(job);
    reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_LOCK));
    reg_write(REG_CTRL, CTRL_ENABLE);
    fork
      ring_consumer();
      verify_count_gaps(flywheel_stream.size());
    join_none
    start_consumer();
    flywheel_poll_start();
    feed_on = 1'b1;

    // LOCK at frame 1's marker, the interrupt cleared before the slip
    gap_wait_beats(first[1] + marker + LOCK_LATENCY + 20, at, what);
    falsehit_check_lock(1, first[1], marker, $sformatf("%s, first lock", what));
    reg_write(REG_IRQ_STATUS, 32'h3FFF);
    reg_check(REG_STATUS, 32'h3, GAP_LOCK, $sformatf("%s: STATUS.SYNC before the slip", what));
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 1, $sformatf("%s: CNT_LOCK before the slip", what));
    check(slot_beats < 2 * period, $sformatf(
          "testbench, %s: the slip came before the interrupt was cleared", what));

    // VERIFY at frame 2's marker with one loss, its provisional codeword stored
    gap_wait_beats(first[2] + marker + 40, at, what);
    reg_check(REG_STATUS, 32'h3, GAP_VERIFY, $sformatf("%s: STATUS.SYNC after frame 2's marker",
                                                       what));
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 1, $sformatf(
              "%s: CNT_LOCK_LOSS after frame 2's marker", what));
    reg_check(REG_NEXT_SEQ, 32'hFFFF, 3, $sformatf(
              "%s: NEXT_SEQ after frame 2's marker (frames 0 and 1, the codeword at the old position)",
              what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, $sformatf(
              "%s: CNT_DROP_CW after frame 2's marker", what));
    reg_check(REG_IRQ_STATUS, 32'((1 << IRQ_LOSS) | (1 << IRQ_DROP)), 32'(1 << IRQ_LOSS),
              $sformatf("%s: IRQ_STATUS.LOSS and DROP after frame 2's marker", what));
    reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_LOSS));

    // VERIFY moved to the copy, whose provisional codeword is stored in the buffer given back
    gap_wait_beats(copy + marker + 40, at, what);
    reg_check(REG_STATUS, 32'h3, GAP_VERIFY, $sformatf("%s: STATUS.SYNC after the copy", what));
    reg_check(GAP_REG_MARKER_BEAT, 32'hFFFF_FFFF, gap_marker_beat(copy), $sformatf(
              "%s: MARKER_BEAT after the copy", what));
    reg_check(REG_NEXT_SEQ, 32'hFFFF, 3, $sformatf("%s: NEXT_SEQ after the copy", what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, $sformatf("%s: CNT_DROP_CW after the copy", what));
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 1, $sformatf("%s: CNT_LOCK_LOSS after the copy",
                                                             what));
    reg_check(REG_IRQ_STATUS, 32'((1 << IRQ_LOSS) | (1 << IRQ_DROP)), 0, $sformatf(
              "%s: IRQ_STATUS.LOSS and DROP after the copy", what));
    if (busy)
      check_eq(records_valid(), 0, $sformatf(
               "testbench, %s: a record while the copy is provisional", what));
    check(slot_beats < first[3], $sformatf(
          "testbench, %s: frame 3's marker came before the reads after the copy", what));

    // LOCK at frame 3's marker, whose codeword is stored and committed as SEQ 3
    gap_wait_beats(first[3] + marker + LOCK_LATENCY + 20, at, what);
    falsehit_check_lock(2, first[3], marker, $sformatf("%s, lock after the move", what));
    reg_check(REG_STATUS, 32'h3, GAP_LOCK, $sformatf("%s: STATUS.SYNC after frame 3's marker",
                                                     what));
    reg_check(GAP_REG_MARKER_BEAT, 32'hFFFF_FFFF, gap_marker_beat(first[3]), $sformatf(
              "%s: MARKER_BEAT after frame 3's marker", what));
    reg_check(REG_NEXT_SEQ, 32'hFFFF, 4, $sformatf("%s: NEXT_SEQ after frame 3's marker", what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, (invert && busy) ? 1 : 0, $sformatf(
              "%s: CNT_DROP_CW after frame 3's marker", what));
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 2, $sformatf("%s: CNT_LOCK after frame 3's marker",
                                                        what));
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 1, $sformatf(
              "%s: CNT_LOCK_LOSS after frame 3's marker", what));
    reg_check(REG_IRQ_STATUS, 32'((1 << IRQ_LOCK) | (1 << IRQ_LOSS) | (1 << IRQ_DROP)),
              32'(1 << IRQ_LOCK), $sformatf("%s: IRQ_STATUS after frame 3's marker", what));

    if (busy) begin
      // frame 4 finds every buffer held, and all its beats are counted ahead of frame 5's codeword
      gap_wait_beats(first[4] + marker + 12, at, what);
      reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 1, $sformatf(
                "%s: CNT_DROP_CW after frame 4's marker (frame 4's codeword)", what));
      reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_DROP), 32'(1 << IRQ_DROP), $sformatf(
                "%s: IRQ_STATUS.DROP after frame 4's marker", what));
      gap_wait_beats(first[5] + 12, at, what);
      reg_check(REG_CNT_DROP_BEAT, 32'hFFFF_FFFF, codeword, $sformatf(
                "%s: CNT_DROP_BEAT ahead of frame 5's codeword", what));
      reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 1, $sformatf(
                "%s: CNT_DROP_CW ahead of frame 5's codeword", what));
      check(slot_beats < first[5] + marker, $sformatf(
            "testbench, %s: drop counters read after frame 5's marker", what));
    end

    // codewords 0 and 1 must still hold their buffers at frame 5's marker for the drops counted
    // above, which no record before the last beat shows
    gap_wait_beats(flywheel_stream.size(), at, what);
    if (busy)
      check_eq(records_valid(), 0, $sformatf(
               "testbench, %s: a record before the last input beat, so a buffer may have come free",
               what));
    drain_records(300_000, count);
    consumer_stop();
    flywheel_poll_stop();
    check_eq(verify_gaps, 0, $sformatf("testbench, %s: cycles without a beat inside the input",
                                       what));

    trace = verify_trace(states, optional, loss_states, lock_states, segment, status_at, loss_at,
                         lock_at, trace_ok);
    $display("%s: STATUS.SYNC %s", what, trace);
    check(trace_ok, $sformatf("%s: STATUS.SYNC went %s", what, trace));
    if (trace_ok) begin
      flywheel_check_counter(REG_CNT_LOCK_LOSS, segment, status_at, loss_at, "CNT_LOCK_LOSS");
      flywheel_check_counter(REG_CNT_LOCK, segment, status_at, lock_at, "CNT_LOCK");
    end
    flywheel_check_markers(marker_expected, what);

    check_sequence(0, 0, kinds.size(), list);
    sync_check_records(list, kinds, expected, frames, job, what);
    foreach (list[i])
      if (i != 2)
        check_eq(match_frame(list[i], frames, 0), i, $sformatf(
                 "%s: frame of the bytes of SEQ %0d", what, i));
    if (list.size() > 2)
      check_eq(list[2].flags(), 32'(1 << SYNC_FLAG_LOST), $sformatf(
               "%s: FLAGS of SEQ 2, ended by the slip", what));
    good = 0;
    foreach (kinds[i]) if (kinds[i] == SYNC_RECORD_SENT) good++;
    reg_check(REG_NEXT_SEQ, 32'hFFFF, kinds.size(), $sformatf("%s: NEXT_SEQ at the end", what));
    reg_check(REG_CNT_RECORDS, 32'hFFFF_FFFF, kinds.size(), $sformatf("%s: CNT_RECORDS", what));
    reg_check(REG_CNT_GOOD, 32'hFFFF_FFFF, good, $sformatf("%s: CNT_GOOD", what));
    reg_check(REG_CNT_FAILED, 32'hFFFF_FFFF, kinds.size() - good, $sformatf("%s: CNT_FAILED",
                                                                          what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, dropped, $sformatf("%s: CNT_DROP_CW at the end",
                                                                 what));
    reg_check(REG_CNT_DROP_BEAT, 32'hFFFF_FFFF, dropped * codeword, $sformatf(
              "%s: CNT_DROP_BEAT at the end", what));
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 2, $sformatf("%s: CNT_LOCK at the end", what));
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 1, $sformatf("%s: CNT_LOCK_LOSS at the end", what));
    reg_check(REG_IRQ_STATUS, 32'((1 << IRQ_LOCK) | (1 << IRQ_LOSS) | (1 << IRQ_DROP)),
              32'((1 << IRQ_LOCK) | (busy ? 1 << IRQ_DROP : 0)), $sformatf(
              "%s: IRQ_STATUS at the end", what));
    reg_check(REG_STATUS, 32'h3, GAP_LOCK, $sformatf("%s: STATUS.SYNC at the end", what));
    free_frames(frames);
  endtask
