  // frame period of the code and decoder specification (Slot stream and marker)
  function automatic int verify_spec_period(input int mode);
    case (mode)
      MODE_M16: return 3_812;
      MODE_M32: return 6_112;
      MODE_M64: return 10_208;
      default: return 17_536;
    endcase
  endfunction

  // Every marker start listed reaches ACQ_THR and no other position does, and the positions that
  // sync checks without a marker there stay below LOCK_THR.
  function automatic void verify_check_input(input int mode, ref int acquired[$], ref int missed[$]);
    int marker;
    marker = marker_beats(mode);
    for (int s = 0; s + marker <= flywheel_stream.size(); s++) begin
      int hits;
      hits = sync_hits(flywheel_stream, s, mode);
      if (flywheel_listed(acquired, s))
        check(hits >= acq_threshold(mode), $sformatf(
              "input: marker at beat %0d below the acquisition threshold (%0d)", s, hits));
      else if (hits >= acq_threshold(mode))
        fail($sformatf("input: acquisition hit for a marker at beat %0d (%0d)", s, hits));
      if (flywheel_listed(missed, s))
        check(hits < lock_threshold(mode), $sformatf(
              "input: the check at beat %0d reaches the lock threshold (%0d)", s, hits));
    end
  endfunction

  function automatic int verify_order_mode(input int order);
    int mode;
    mode = $clog2(order) - 4;
    check(order == 16 << mode && mode >= MODE_M16 && mode <= MODE_M128, $sformatf(
          "testbench: M = %0d", order));
    check_eq(frame_beats(mode), verify_spec_period(mode), $sformatf(
             "M = %0d: frame period of the model", order));
    check_eq(marker_beats(mode), 32 * order / LANES, $sformatf("M = %0d: marker beats of the model",
                                                               order));
    return mode;
  endfunction

  // cycles without a beat between the first and the last beat of the input
  int verify_gaps = 0;

  task automatic verify_count_gaps(input longint unsigned total);
    longint unsigned last;
    while (slot_beats == 0) @(posedge clk);
    verify_gaps = 0;
    last = slot_beats;
    while (slot_beats < total) begin
      @(posedge clk);
      if (slot_beats == last) verify_gaps++;
      last = slot_beats;
    end
  endtask

  // STATUS.SYNC reads of the APB log, cut into segments at every change, against the expected
  // states. A state marked optional may fall between two reads, and the state after it then
  // merges with the segment before when they are the same. Each segment takes the counter values
  // of the state it matched.
  function automatic string verify_trace(ref int states[$], ref bit optional[$], ref int loss[$],
                                         ref int lock[$], ref int segment[$], ref int status_at[$],
                                         ref int loss_at[$], ref int lock_at[$], output bit ok);
    int    seen[$];
    int    matched;
    string trace;
    segment.delete();
    status_at.delete();
    loss_at.delete();
    lock_at.delete();
    foreach (apb_log[i]) begin
      if (apb_log[i].write || apb_log[i].addr != REG_STATUS) continue;
      if (seen.size() == 0 || seen[$] != int'(apb_log[i].data[1:0]))
        seen.push_back(int'(apb_log[i].data[1:0]));
      status_at.push_back(i);
      segment.push_back(seen.size() - 1);
    end
    trace = "";
    foreach (seen[i]) trace = {trace, (i == 0) ? "" : " ", sync_state_name(seen[i])};

    ok = 1'b1;
    matched = 0;
    foreach (states[i]) begin
      if (matched < seen.size() && seen[matched] == states[i]) begin
        loss_at.push_back(loss[i]);
        lock_at.push_back(lock[i]);
        matched++;
      end else if (matched > 0 && seen[matched-1] == states[i]) begin
        continue;
      end else if (!optional[i]) begin
        ok = 1'b0;
        break;
      end
    end
    if (matched != seen.size()) ok = 1'b0;
    return trace;
  endfunction

  // A second slip while sync verifies a new position, at M = +order. With +slip=k (2 to 40) sync
  // locks on frames 0 and 1, k silent beats ahead of frame 2 move its marker late, and sync
  // follows it from FLYWHEEL into VERIFY with LOSS_COUNT at +loss. With +slip=0 the second slip
  // comes at the first acquisition instead. Then +back=j beats are taken out of the provisional
  // codeword, so the next marker comes j beats ahead of the check beat (back at the old position
  // when j = k). VERIFY must move to it and lock at the marker after it, within two frame periods
  // of its first beat.
  task automatic test_verify_slip();
    top_frame               frames         [$];
    top_frame               expected       [$];
    int                     kinds          [$];
    top_record              list           [$];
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
    int                     slip;
    int                     back;
    int                     loss;
    int                     slipped;
    int                     moved;
    int                     lost;
    int                     count_frames;
    int                     period;
    int                     marker;
    int                     codeword;
    int                     cut;
    int                     clean_start;
    int                     moved_seq;
    int unsigned            rises;
    int unsigned            count;
    longint unsigned        at;
    longint unsigned        start;
    longint unsigned        worst_clean;
    longint unsigned        worst_marker;
    bit                     trace_ok;
    string                  what;
    string                  trace;

    order = 16;
    slip = 0;
    back = 1;
    loss = LOSS_COUNT;
    void'($value$plusargs("order=%d", order));
    void'($value$plusargs("slip=%d", slip));
    void'($value$plusargs("back=%d", back));
    void'($value$plusargs("loss=%d", loss));
    mode = verify_order_mode(order);
    check(slip == 0 || (slip >= 2 && slip <= 40), $sformatf(
          "testbench: first slip of %0d beats outside 2 to 40", slip));
    check(back >= 1 && (slip == 0 || back <= slip), $sformatf(
          "testbench: %0d beats taken out against a first slip of %0d", back, slip));
    check(loss >= 2 && loss <= 4, $sformatf("testbench: LOSS_COUNT %0d outside 2 to 4", loss));
    what = (slip == 0) ? $sformatf("M = %0d, %0d beats early at acquisition", order, back) :
        $sformatf("M = %0d, +%0d then -%0d beats, LOSS_COUNT %0d", order, slip, back, loss);
    period = frame_beats(mode);
    marker = marker_beats(mode);
    codeword = codeword_beats(mode);
    u_watchdog.set_limit(64'(12 * period) + 300_000);

    // frame 2 slipped after two frames in LOCK, or frame 0 at acquisition
    slipped = (slip > 0) ? 2 : 0;
    moved = slipped + 1;
    lost = (slip > 0) ? 1 : 0;
    count_frames = slipped + 4;
    cut = marker + codeword / 2;
    job = make_job(8'hA7, 8, 1, sync_scale(mode), 40, 0, mode);
    for (int f = 0; f < count_frames; f++)
      frames.push_back(new_frame(seed * 100 + 20 + f, 0, 0, mode));

    flywheel_stream.delete();
    for (int f = 0; f < count_frames; f++) begin
      if (f == slipped && slip > 0) flywheel_silence(slip);
      first.push_back(flywheel_stream.size());
      if (f == slipped) begin
        flywheel_feed(frames[f].h, 0, cut - 1);
        clean_start = flywheel_stream.size();
        flywheel_feed(frames[f].h, cut + back, period - 1);
      end else begin
        flywheel_feed(frames[f].h, 0, period - 1);
      end
    end
    foreach (first[f]) acquired.push_back(first[f]);
    if (slip > 0) missed.push_back(slipped * period);
    missed.push_back(first[slipped] + period);
    check_eq(first[moved], first[slipped] + period - back, "input: the moved marker");
    if (slip > 0 && back == slip)
      check_eq(first[moved], moved * period, "input: the moved marker at the old position");
    verify_check_input(mode, acquired, missed);

    // records: the frames ahead of the slipped one, the codeword started at the old position,
    // then every frame from the moved marker on
    for (int f = 0; f < count_frames; f++) begin
      if (f == slipped) begin
        if (slip > 0) begin
          expected.push_back(null);
          kinds.push_back(SYNC_RECORD_LOST);
        end
        continue;
      end
      if (f == moved) moved_seq = kinds.size();
      expected.push_back(frames[f]);
      kinds.push_back(SYNC_RECORD_SENT);
    end

    // every hit is acted on: acquisition, the checks, the re-acquisition and the move
    foreach (first[f]) marker_expected.push_back(gap_marker_beat(first[f]));
    if (slip > 0) states = '{SYNC_STATE_SEARCH, SYNC_STATE_VERIFY, SYNC_STATE_LOCK,
                             SYNC_STATE_FLYWHEEL, SYNC_STATE_VERIFY, SYNC_STATE_LOCK};
    else states = '{SYNC_STATE_SEARCH, SYNC_STATE_VERIFY, SYNC_STATE_LOCK};
    if (slip > 0) begin
      optional = '{0, 0, 0, slip < 16, 0, 0};
      loss_states = '{0, 0, 0, 0, 1, 1};
      lock_states = '{0, 0, 1, 1, 1, 2};
    end else begin
      optional = '{0, 0, 0};
      loss_states = '{0, 0, 0};
      lock_states = '{0, 0, 1};
    end

    axi_random(100, 0, 0);
    u_slot_source.gap_percent = 0;
    setup_ring(16);
    set_sync(mode);
    reg_write(REG_SYNC_CFG, 32'(loss << 16));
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

    if (slip > 0) begin
      // LOCK at frame 1's marker, the interrupt cleared before the first slip
      gap_wait_beats(first[1] + marker + LOCK_LATENCY + 20, at, what);
      check_eq(irq_rises, 1, $sformatf("%s: lock interrupts before the slips", what));
      reg_write(REG_IRQ_STATUS, 32'h3FFF);
      reg_check(REG_STATUS, 32'h3, GAP_LOCK, $sformatf("%s: STATUS.SYNC before the slips", what));
      reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 1, $sformatf("%s: CNT_LOCK before the slips", what));
      check(slot_beats < slipped * period, $sformatf(
            "testbench, %s: the first slip came before the interrupt was cleared", what));

      // VERIFY at frame 2's marker, one loss counted, and the codeword at the old position
      gap_wait_beats(first[slipped] + marker + 40, at, what);
      reg_check(REG_STATUS, 32'h3, GAP_VERIFY, $sformatf("%s: STATUS.SYNC after the first slip",
                                                         what));
      reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 1, $sformatf(
                "%s: CNT_LOCK_LOSS after the first slip", what));
      reg_check(REG_NEXT_SEQ, 32'hFFFF, 3, $sformatf(
                "%s: NEXT_SEQ after the first slip (frames 0 and 1, the codeword at the old position)",
                what));
      reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_LOSS), 32'(1 << IRQ_LOSS), $sformatf(
                "%s: IRQ_STATUS.LOSS after the first slip", what));
      reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_LOSS));
    end else begin
      gap_wait_beats(first[0] + marker + 40, at, what);
      reg_check(REG_STATUS, 32'h3, GAP_VERIFY, $sformatf("%s: STATUS.SYNC after frame 0's marker",
                                                         what));
      reg_check(REG_NEXT_SEQ, 32'hFFFF, 0, $sformatf("%s: NEXT_SEQ after frame 0's marker", what));
    end
    check(slot_beats < first[slipped] + period - back, $sformatf(
          "testbench, %s: the moved marker came before the reads of VERIFY", what));
    check_eq(irq_rises, lost, $sformatf("%s: lock interrupts ahead of the moved marker", what));

    // the lock interrupt after the second slip
    rises = irq_rises;
    start = cycle;
    while (irq_rises == rises && cycle - start < 4 * period) @(posedge clk);
    check(irq_rises == rises + 1, $sformatf("%s: no lock after the second slip", what));
    worst_clean = 0;
    worst_marker = 0;
    if (irq_rises == rises + 1) begin
      check(irq_rise_beats >= first[moved+1] + marker, $sformatf(
            "%s: lock at beat %0d, before the marker behind the moved one ended (beat %0d)", what,
            irq_rise_beats, first[moved+1] + marker));
      sync_lock_bound(what, period, clean_start, first[moved], worst_clean, worst_marker);
      sync_lock_summary($sformatf("after a second slip in VERIFY (%s)", what), period,
                        worst_clean, worst_marker);
    end

    // LOCK at the marker behind the moved one, which commits the moved codeword
    gap_wait_beats(first[moved+1] + marker + 40, at, what);
    reg_check(REG_STATUS, 32'h3, GAP_LOCK, $sformatf("%s: STATUS.SYNC after the lock", what));
    reg_check(REG_NEXT_SEQ, 32'hFFFF, moved_seq + 2, $sformatf(
              "%s: NEXT_SEQ after the lock (the moved codeword and the one behind it)", what));
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 1 + lost, $sformatf("%s: CNT_LOCK after the lock",
                                                              what));
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, lost, $sformatf(
              "%s: CNT_LOCK_LOSS after the lock", what));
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

    // MARKER_BEAT takes every marker, the moved one included
    flywheel_check_markers(marker_expected, what);

    // one record for each accepted codeword, in order, the moved codeword decoded
    check_sequence(0, 0, kinds.size(), list);
    sync_check_records(list, kinds, expected, frames, job, what);
    if (list.size() > moved_seq)
      check_eq(match_frame(list[moved_seq], frames, 0), moved, $sformatf(
               "%s: frame of the bytes of SEQ %0d (frame %0d expected)", what, moved_seq, moved));
    if (slip > 0 && list.size() > 2)
      check_eq(list[2].flags(), 32'(1 << SYNC_FLAG_LOST), $sformatf(
               "%s: FLAGS of SEQ 2, ended by the first slip", what));
    reg_check(REG_NEXT_SEQ, 32'hFFFF, kinds.size(), $sformatf("%s: NEXT_SEQ at the end", what));
    reg_check(REG_CNT_RECORDS, 32'hFFFF_FFFF, kinds.size(), $sformatf("%s: CNT_RECORDS", what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, $sformatf("%s: CNT_DROP_CW", what));
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 1 + lost, $sformatf("%s: CNT_LOCK at the end", what));
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, lost, $sformatf("%s: CNT_LOCK_LOSS at the end",
                                                              what));
    reg_check(REG_IRQ_STATUS, 32'((1 << IRQ_LOCK) | (1 << IRQ_LOSS) | (1 << IRQ_DROP)),
              32'(1 << IRQ_LOCK), $sformatf("%s: IRQ_STATUS at the end", what));
    reg_check(REG_STATUS, 32'h3, GAP_LOCK, $sformatf("%s: STATUS.SYNC at the end", what));
    free_frames(frames);
  endtask

  // A miss in VERIFY while two codewords decode, at M = 16 and rate 1/2 (+rate=1 for 2/3), with
  // the iteration limit at 16, early stopping off and the sync registers at their reset values.
  // Frames 0 and 1 are accepted and hold two buffers for the whole input. +slip=k silent beats
  // ahead of frame 2 move its marker late, so the codeword that FLYWHEEL starts at the old
  // position ends with SYNC_LOST at the hit and frame 2's provisional codeword takes the third
  // buffer. +late=j silent beats near the end of frame 2 then move frame 3's marker j beats past
  // the check beat, so VERIFY misses and discards frame 2's codeword, and frame 3's marker enters
  // VERIFY from SEARCH. The discarded codeword gives its buffer back at once, so frame 3's
  // provisional codeword is stored, committed at frame 4's marker and decoded. Frames 4 and 5
  // find every buffer held and are dropped.
  task automatic test_verify_miss_busy();
    localparam int FRAMES = 6;
    localparam int LIMIT = 16;
    localparam int TAIL = 16;
    top_frame               frames     [$];
    top_frame               expected   [$];
    int                     kinds      [$];
    top_record              list       [$];
    int                     first      [$];
    int                     acquired   [$];
    int                     missed     [$];
    int                     states     [$];
    bit                     optional   [$];
    int                     loss_states[$];
    int                     lock_states[$];
    int                     segment    [$];
    int                     status_at  [$];
    int                     loss_at    [$];
    int                     lock_at    [$];
    job_t                   job;
    int                     rate;
    int                     slip;
    int                     late;
    int                     period;
    int                     marker;
    int                     codeword;
    int                     good;
    int unsigned            count;
    longint unsigned        at;
    bit                     trace_ok;
    string                  what;
    string                  trace;

    rate = RATE_12;
    slip = 2;
    late = 1;
    void'($value$plusargs("rate=%d", rate));
    void'($value$plusargs("slip=%d", slip));
    void'($value$plusargs("late=%d", late));
    check(slip >= 2 && slip <= 30, $sformatf("testbench: slip of %0d beats outside 2 to 30", slip));
    check(late >= 1 && late <= 8, $sformatf("testbench: %0d late beats outside 1 to 8", late));
    what = $sformatf("%s, slip +%0d, frame 3 %0d beats late", mode_name(MODE_M16, rate), slip,
                     late);
    period = frame_beats(MODE_M16);
    marker = marker_beats(MODE_M16);
    codeword = codeword_beats(MODE_M16);
    check_eq(period, verify_spec_period(MODE_M16), "frame period of the model");
    check_eq(codeword, 3_780, "codeword beats of the model at M = 16");
    u_watchdog.set_limit(400_000);
    job = make_job(8'hE5, LIMIT, 0, sync_scale(MODE_M16), 40, 0, MODE_M16, rate);

    // frames 0 and 1, k silent beats, frame 2 with j silent beats in its last codeword beats, then
    // frames 3, 4 and 5
    flywheel_stream.delete();
    for (int f = 0; f < FRAMES; f++) begin
      frames.push_back(new_frame(seed * 100 + 30 + f, 0, 0, MODE_M16, rate));
      frames[f].decode(job);
      check(frames[f].crc, $sformatf("input: clean frame %0d fails its CRC in the model", f));
      if (f == 2) flywheel_silence(slip);
      first.push_back(flywheel_stream.size());
      if (f == 2) begin
        flywheel_feed(frames[f].h, 0, period - TAIL - 1);
        flywheel_silence(late);
        flywheel_feed(frames[f].h, period - TAIL, period - 1);
      end else begin
        flywheel_feed(frames[f].h, 0, period - 1);
      end
    end
    foreach (first[f]) acquired.push_back(first[f]);
    missed = '{2 * period, first[2] + period};
    check_eq(first[3], first[2] + period + late, "input: frame 3's marker past the check beat");
    verify_check_input(MODE_M16, acquired, missed);

    // records: codewords 0 and 1, the codeword ended by the slip, then frame 3's codeword
    for (int f = 0; f < 2; f++) begin
      expected.push_back(frames[f]);
      kinds.push_back(SYNC_RECORD_SENT);
    end
    expected.push_back(null);
    kinds.push_back(SYNC_RECORD_LOST);
    expected.push_back(frames[3]);
    kinds.push_back(SYNC_RECORD_SENT);

    // SEARCH lasts j beats and FLYWHEEL k, either of which may fall between two reads
    states = '{SYNC_STATE_SEARCH, SYNC_STATE_VERIFY, SYNC_STATE_LOCK, SYNC_STATE_FLYWHEEL,
               SYNC_STATE_VERIFY, SYNC_STATE_SEARCH, SYNC_STATE_VERIFY, SYNC_STATE_LOCK};
    optional = '{0, 0, 0, slip < 16, 0, 1, 0, 0};
    loss_states = '{0, 0, 0, 0, 1, 1, 1, 1};
    lock_states = '{0, 0, 1, 1, 1, 1, 1, 2};

    axi_random(100, 0, 0);
    u_slot_source.gap_percent = 0;
    setup_ring(16);
    reg_check(REG_SYNC_ACQ, 32'hFFFF_FFFF, SYNC_ACQ_RESET, "SYNC_ACQ at its reset value");
    reg_check(REG_SYNC_LOCK, 32'hFFFF_FFFF, SYNC_LOCK_RESET, "SYNC_LOCK at its reset value");
    reg_check(REG_SYNC_CFG, 32'hFFFF_FFFF, SYNC_CFG_RESET, "SYNC_CFG at its reset value");
    push_job(job);
    reg_write(REG_CTRL, CTRL_ENABLE);
    fork
      ring_consumer();
      verify_count_gaps(flywheel_stream.size());
    join_none
    start_consumer();
    flywheel_poll_start();
    feed_on = 1'b1;

    // LOCK at frame 1's marker
    gap_wait_beats(first[1] + marker + LOCK_LATENCY + 20, at, what);
    reg_check(REG_STATUS, 32'h3, GAP_LOCK, $sformatf("%s: STATUS.SYNC after frame 1's marker",
                                                     what));
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 1, $sformatf("%s: CNT_LOCK after frame 1's marker", what));

    // VERIFY at frame 2's marker, frame 2's provisional codeword stored
    gap_wait_beats(first[2] + marker + 40, at, what);
    reg_check(REG_STATUS, 32'h3, GAP_VERIFY, $sformatf("%s: STATUS.SYNC after frame 2's marker",
                                                       what));
    reg_check(REG_NEXT_SEQ, 32'hFFFF, 3, $sformatf(
              "%s: NEXT_SEQ after frame 2's marker (codewords 0 and 1, the one ended by the slip)",
              what));
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 1, $sformatf(
              "%s: CNT_LOCK_LOSS after frame 2's marker", what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, $sformatf(
              "%s: CNT_DROP_CW after frame 2's marker (its provisional codeword dropped)", what));
    reg_check(REG_IRQ_STATUS, 32'((1 << IRQ_LOSS) | (1 << IRQ_DROP)), 32'(1 << IRQ_LOSS),
              $sformatf("%s: IRQ_STATUS.LOSS and DROP after frame 2's marker", what));
    reg_write(REG_IRQ_STATUS, 32'h3FFF);
    check_eq(records_valid(), 0, $sformatf("testbench, %s: a record while frame 2 is provisional",
                                           what));
    check(slot_beats < first[3] - late, $sformatf(
          "testbench, %s: the check beat came before the reads of VERIFY", what));

    // VERIFY again at frame 3's marker after the miss, frame 3's codeword stored in the buffer
    // that frame 2's codeword gave back
    gap_wait_beats(first[3] + marker + 40, at, what);
    reg_check(REG_STATUS, 32'h3, GAP_VERIFY, $sformatf("%s: STATUS.SYNC after frame 3's marker",
                                                       what));
    reg_check(REG_NEXT_SEQ, 32'hFFFF, 3, $sformatf("%s: NEXT_SEQ after frame 3's marker", what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, $sformatf(
              "%s: CNT_DROP_CW after frame 3's marker (its provisional codeword dropped)", what));
    reg_check(REG_IRQ_STATUS, 32'((1 << IRQ_LOSS) | (1 << IRQ_DROP)), 0, $sformatf(
              "%s: IRQ_STATUS.LOSS and DROP after the miss in VERIFY", what));
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 1, $sformatf(
              "%s: CNT_LOCK_LOSS after the miss in VERIFY", what));
    check(slot_beats < first[4], $sformatf(
          "testbench, %s: frame 4's marker came before the reads of VERIFY", what));

    // LOCK at frame 4's marker, which commits frame 3's codeword as SEQ 3 and finds every buffer
    // held for frame 4's codeword
    gap_wait_beats(first[4] + marker + 12, at, what);
    reg_check(REG_STATUS, 32'h3, GAP_LOCK, $sformatf("%s: STATUS.SYNC after frame 4's marker",
                                                     what));
    reg_check(REG_NEXT_SEQ, 32'hFFFF, 4, $sformatf("%s: NEXT_SEQ after frame 4's marker", what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 1, $sformatf(
              "%s: CNT_DROP_CW after frame 4's marker (frame 4's codeword)", what));
    reg_check(REG_IRQ_STATUS, 32'((1 << IRQ_LOCK) | (1 << IRQ_DROP)),
              32'((1 << IRQ_LOCK) | (1 << IRQ_DROP)), $sformatf(
              "%s: IRQ_STATUS.LOCK and DROP after frame 4's marker", what));
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 2, $sformatf("%s: CNT_LOCK after frame 4's marker", what));

    // every beat of frame 4's codeword counted, ahead of frame 5's codeword
    gap_wait_beats(first[5] + 12, at, what);
    reg_check(REG_CNT_DROP_BEAT, 32'hFFFF_FFFF, codeword, $sformatf(
              "%s: CNT_DROP_BEAT ahead of frame 5's codeword", what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 1, $sformatf(
              "%s: CNT_DROP_CW ahead of frame 5's codeword", what));
    check(slot_beats < first[5] + marker, $sformatf(
          "testbench, %s: drop counters read after frame 5's marker", what));

    // An inner pass at M = 16 takes 945 steps of its segments in lockstep, so 16 passes of
    // codeword 0, which starts no earlier than its commit at frame 1's marker, outlast the input
    // and frame 5's codeword is dropped too.
    gap_wait_beats(flywheel_stream.size(), at, what);
    check_eq(records_valid(), 0, $sformatf(
             "testbench, %s: a record before the last input beat, so a buffer may have come free",
             what));
    wait_cycles(100);
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 2, $sformatf(
              "%s: CNT_DROP_CW after the input (frames 4 and 5)", what));
    reg_check(REG_CNT_DROP_BEAT, 32'hFFFF_FFFF, 2 * codeword, $sformatf(
              "%s: CNT_DROP_BEAT after the input", what));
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

    // one record for each accepted codeword, in order
    check_sequence(0, 0, kinds.size(), list);
    sync_check_records(list, kinds, expected, frames, job, what);
    if (list.size() == kinds.size()) begin
      check_eq(match_frame(list[3], frames, 0), 3, $sformatf(
               "%s: frame of the bytes of SEQ 3 (frame 3 expected)", what));
      check_eq(list[2].flags(), 32'(1 << SYNC_FLAG_LOST), $sformatf(
               "%s: FLAGS of SEQ 2, ended by the slip", what));
    end
    good = 0;
    foreach (kinds[i])
      if (kinds[i] == SYNC_RECORD_SENT && expected[i].crc && expected[i].ovf == 0) good++;
    reg_check(REG_NEXT_SEQ, 32'hFFFF, kinds.size(), $sformatf("%s: NEXT_SEQ at the end", what));
    reg_check(REG_CNT_RECORDS, 32'hFFFF_FFFF, kinds.size(), $sformatf("%s: CNT_RECORDS", what));
    reg_check(REG_CNT_GOOD, 32'hFFFF_FFFF, good, $sformatf("%s: CNT_GOOD", what));
    reg_check(REG_CNT_FAILED, 32'hFFFF_FFFF, kinds.size() - good, $sformatf("%s: CNT_FAILED",
                                                                          what));
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 2, $sformatf("%s: CNT_LOCK at the end", what));
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 1, $sformatf("%s: CNT_LOCK_LOSS at the end", what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 2, $sformatf("%s: CNT_DROP_CW at the end", what));
    reg_check(REG_CNT_DROP_BEAT, 32'hFFFF_FFFF, 2 * codeword, $sformatf(
              "%s: CNT_DROP_BEAT at the end", what));
    reg_check(REG_IRQ_STATUS, 32'((1 << IRQ_LOCK) | (1 << IRQ_LOSS) | (1 << IRQ_DROP)),
              32'((1 << IRQ_LOCK) | (1 << IRQ_DROP)), $sformatf("%s: IRQ_STATUS at the end", what));
    reg_check(REG_STATUS, 32'h3, GAP_LOCK, $sformatf("%s: STATUS.SYNC at the end", what));
    free_frames(frames);
  endtask
