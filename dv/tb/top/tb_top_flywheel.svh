  // the slot input of a test as the ingest takes it, built while the items are queued
  sync_beat_t flywheel_stream[$];

  function automatic void flywheel_feed(input int h, input int first, input int last);
    sync_beat_t beat;
    sync_feed_part(h, first, last);
    for (int b = first; b <= last; b++) begin
      beat.h = h;
      beat.beat = b;
      flywheel_stream.push_back(beat);
    end
  endfunction

  function automatic void flywheel_silence(input int beats);
    sync_beat_t beat;
    feed_silence(beats);
    beat.h = -1;
    beat.beat = 0;
    repeat (beats) flywheel_stream.push_back(beat);
  endfunction

  function automatic bit flywheel_listed(ref int list[$], input int value);
    foreach (list[i]) if (list[i] == value) return 1'b1;
    return 1'b0;
  endfunction

  // Every marker start of the list reaches ACQ_THR and no other position does, and the positions
  // that sync checks without a marker there stay below LOCK_THR.
  function automatic void flywheel_check_input(ref int acquired[$], ref int missed[$]);
    int marker;
    marker = marker_beats(MODE_M16);
    for (int s = 0; s + marker <= flywheel_stream.size(); s++) begin
      int hits;
      hits = sync_hits(flywheel_stream, s, MODE_M16);
      if (flywheel_listed(acquired, s))
        check(hits >= acq_threshold(MODE_M16), $sformatf(
              "input: marker at beat %0d below the acquisition threshold (%0d)", s, hits));
      else if (hits >= acq_threshold(MODE_M16))
        fail($sformatf("input: acquisition hit for a marker at beat %0d (%0d)", s, hits));
      if (flywheel_listed(missed, s))
        check(hits < lock_threshold(MODE_M16), $sformatf(
              "input: the check at beat %0d reaches the lock threshold (%0d)", s, hits));
    end
  endfunction

  // STATUS, MARKER_BEAT, CNT_LOCK_LOSS and CNT_LOCK read in turn while a flag stays set, each
  // access kept in the APB log
  bit flywheel_poll_on = 1'b0;
  bit flywheel_poll_busy = 1'b0;

  // MARKER_BEAT values of the APB log in order, each change kept once
  function automatic void flywheel_check_markers(ref logic [31:0] expected[$], input string what);
    logic [31:0] reads[$];
    foreach (apb_log[i]) begin
      if (apb_log[i].write || apb_log[i].addr != GAP_REG_MARKER_BEAT) continue;
      if (apb_log[i].data == 0 && reads.size() == 0) continue;
      if (reads.size() == 0 || reads[$] != apb_log[i].data) reads.push_back(apb_log[i].data);
    end
    check_eq(reads.size(), expected.size(), $sformatf("%s: MARKER_BEAT values read", what));
    foreach (expected[i]) begin
      if (i >= reads.size()) break;
      check(reads[i] == expected[i], $sformatf(
            "%s: MARKER_BEAT value %0d read 0x%05h, expected 0x%05h", what, i, reads[i],
            expected[i]));
    end
  endfunction

  task automatic flywheel_poll();
    logic [31:0] data;
    while (flywheel_poll_on) begin
      reg_read(REG_STATUS, data);
      reg_read(GAP_REG_MARKER_BEAT, data);
      reg_read(REG_CNT_LOCK_LOSS, data);
      reg_read(REG_CNT_LOCK, data);
    end
    flywheel_poll_busy = 1'b0;
  endtask

  task automatic flywheel_poll_start();
    apb_idle();
    apb_log.delete();
    apb_log_on = 1'b1;
    flywheel_poll_on = 1'b1;
    flywheel_poll_busy = 1'b1;
    fork
      flywheel_poll();
    join_none
  endtask

  task automatic flywheel_poll_stop();
    flywheel_poll_on = 1'b0;
    while (flywheel_poll_busy) @(posedge clk);
    apb_idle();
    apb_log_on = 1'b0;
  endtask

  // A counter read against the STATUS.SYNC reads around it: the state trace is cut into segments
  // at every change, and a read between two STATUS reads must show the value expected in the
  // segment of one of them.
  function automatic void flywheel_check_counter(input logic [11:0] addr, ref int segment[$],
                                                 ref int status_at[$], ref int expected[$],
                                                 input string name);
    int reads;
    int previous;
    int next;
    reads = 0;
    previous = -1;
    next = 0;
    foreach (apb_log[i]) begin
      if (apb_log[i].write || apb_log[i].addr != addr) continue;
      while (next < status_at.size() && status_at[next] < i) next++;
      previous = next - 1;
      if (previous < 0 || next >= status_at.size()) continue;
      check(apb_log[i].data == expected[segment[previous]] ||
              apb_log[i].data == expected[segment[next]], $sformatf(
            "%s %0d between STATUS.SYNC reads in state segments %0d and %0d, expected %0d or %0d",
            name, apb_log[i].data, segment[previous], segment[next],
            expected[segment[previous]], expected[segment[next]]));
      reads++;
    end
    check(reads > 100, $sformatf("testbench: %0d reads of %s", reads, name));
  endfunction

  // Three re-acquisitions in FLYWHEEL at M = 16, each a late slip of 5 beats after an erased
  // marker. In the first the next marker is at the new position, so VERIFY hits. In the second
  // the next marker is erased, so VERIFY misses and sync searches again. In the third the slip is
  // undone within the provisional codeword, so the next marker sits back at the old position, 5
  // beats ahead of the check beat, and VERIFY moves to it and locks at the marker after it. Each
  // counts exactly one loss of lock, at the hit that enters VERIFY. STATUS.SYNC, MARKER_BEAT and
  // both lock counters are read in turn throughout.
  task automatic test_gap_flywheel_verify();
    localparam int FRAMES = 15;
    localparam int SLIP = 5;
    localparam int EPISODES = 3;
    localparam int INSIDE = 400;
    top_frame               frames        [$];
    top_frame               expected      [$];
    int                     kinds         [$];
    top_record              list          [$];
    int                     first         [FRAMES];
    int                     acquired      [$];
    int                     missed        [$];
    int                     erased        [$];
    int                     slipped       [$];
    int                     acted         [$];
    int                     relock        [EPISODES];
    int                     reacquired    [EPISODES];
    int                     segment       [$];
    int                     status_at     [$];
    int                     states        [$];
    int                     loss_expected [$];
    int                     lock_expected [$];
    logic            [31:0] marker_expected[$];
    job_t                   job;
    int                     period;
    int                     marker;
    longint unsigned        at;
    string                  trace;
    string                  names         [EPISODES];
    u_watchdog.set_limit(600_000);

    period = frame_beats(MODE_M16);
    marker = marker_beats(MODE_M16);
    job = make_job(8'h93, 3, 1, 16, 40, 0);
    names = '{"VERIFY at the new position hits", "VERIFY misses an erased marker",
              "marker back at the old position"};
    erased = '{2, 5, 7, 10};
    slipped = '{3, 6, 11};
    for (int f = 0; f < FRAMES; f++) begin
      frames.push_back(new_frame(seed * 100 + 40 + f, 0, 0));
      if (flywheel_listed(erased, f)) erase_beats(frames[f].h, 0, marker - 1);
    end

    // the input: 5 silent beats ahead of frames 3, 6 and 11, and the last 5 beats of frame 11
    // dropped
    flywheel_stream.delete();
    for (int f = 0; f < FRAMES; f++) begin
      if (flywheel_listed(slipped, f)) flywheel_silence(SLIP);
      first[f] = flywheel_stream.size();
      flywheel_feed(frames[f].h, 0, (f == 11) ? period - SLIP - 1 : period - 1);
    end
    for (int f = 0; f < FRAMES; f++) if (!flywheel_listed(erased, f)) acquired.push_back(first[f]);
    missed = '{first[2], first[3] - SLIP, first[5], first[6] - SLIP, first[7], first[10],
               first[11] - SLIP};
    check_eq(first[12], first[10] + 2 * period, "input: frame 12's marker at the old position");
    flywheel_check_input(acquired, missed);

    // hits that sync acts on, and the frames that end each episode in LOCK
    acted = '{0, 1, 3, 4, 6, 8, 9, 11, 12, 13, 14};
    foreach (acted[i]) marker_expected.push_back(gap_marker_beat(first[acted[i]]));
    reacquired = '{first[3], first[6], first[11]};
    relock = '{first[4], first[9], first[13]};

    axi_random(100, 0, 0);
    u_slot_source.gap_percent = 0;
    setup_ring(16);
    set_sync(MODE_M16);
    push_job(job);
    reg_write(REG_IRQ_STATUS, 32'h3FFF);
    reg_write(REG_CTRL, CTRL_ENABLE);
    flywheel_poll_start();
    feed_on = 1'b1;

    // IRQ_STATUS.LOSS cleared in each VERIFY and still clear once LOCK is regained
    for (int e = 0; e < EPISODES; e++) begin
      gap_wait_beats(reacquired[e] + marker + INSIDE, at, names[e]);
      reg_check(REG_STATUS, 32'h3, GAP_VERIFY, $sformatf("%s: STATUS.SYNC after the hit",
                                                         names[e]));
      reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_LOSS), 32'(1 << IRQ_LOSS), $sformatf(
                "%s: IRQ_STATUS.LOSS after the hit", names[e]));
      reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_LOSS));
      gap_wait_beats(relock[e] + marker + INSIDE, at, names[e]);
      reg_check(REG_STATUS, 32'h3, GAP_LOCK, $sformatf("%s: STATUS.SYNC at the end", names[e]));
      reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_LOSS), 0, $sformatf(
                "%s: IRQ_STATUS.LOSS once VERIFY has ended", names[e]));
    end
    gap_wait_beats(flywheel_stream.size(), at, "input");
    wait_records(15, 100_000, "records");
    wait_cycles(200);
    flywheel_poll_stop();

    // STATUS.SYNC in order, cut into segments
    foreach (apb_log[i]) begin
      if (apb_log[i].write || apb_log[i].addr != REG_STATUS) continue;
      if (states.size() == 0 || states[$] != int'(apb_log[i].data[1:0]))
        states.push_back(int'(apb_log[i].data[1:0]));
      status_at.push_back(i);
      segment.push_back(states.size() - 1);
    end
    trace = "";
    foreach (states[i]) trace = {trace, $sformatf("%0d", states[i])};
    $display("STATUS.SYNC went %s (0 SEARCH, 1 VERIFY, 2 LOCK, 3 FLYWHEEL)", trace);
    check(trace == "01231231012312", $sformatf(
          "STATUS.SYNC went %s, expected 01231231012312", trace));

    // a loss at each hit that enters VERIFY from FLYWHEEL and none at a miss or a move in VERIFY
    if (trace == "01231231012312") begin
      loss_expected = '{0, 0, 0, 0, 1, 1, 1, 2, 2, 2, 2, 2, 3, 3};
      lock_expected = '{0, 0, 1, 1, 1, 2, 2, 2, 2, 2, 3, 3, 3, 4};
      if (invert) for (int s = 8; s < 14; s++) loss_expected[s]++;
      flywheel_check_counter(REG_CNT_LOCK_LOSS, segment, status_at, loss_expected,
                             "CNT_LOCK_LOSS");
      flywheel_check_counter(REG_CNT_LOCK, segment, status_at, lock_expected, "CNT_LOCK");
    end

    // MARKER_BEAT takes each hit acted on, the marker back at the old position included
    flywheel_check_markers(marker_expected, "flywheel-verify");

    // records: the codewords accepted at the old position are decoded, those it started before
    // each hit are lost, and the provisional codewords of the VERIFY that missed and of the one
    // that moved are not reported
    for (int f = 0; f < FRAMES; f++) begin
      if (f == 3 || f == 6 || f == 11) begin
        expected.push_back(null);
        kinds.push_back(SYNC_RECORD_LOST);
      end
      if (f == 6 || f == 7 || f == 11) continue;
      expected.push_back(frames[f]);
      kinds.push_back(SYNC_RECORD_SENT);
    end
    check_sequence(0, 0, kinds.size(), list);
    sync_check_records(list, kinds, expected, frames, job, "flywheel re-acquisitions");
    reg_check(REG_NEXT_SEQ, 32'hFFFF, kinds.size(), "NEXT_SEQ at the end");
    reg_check(REG_CNT_RECORDS, 32'hFFFF_FFFF, kinds.size(), "CNT_RECORDS");
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, "CNT_DROP_CW");
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 4, "CNT_LOCK at the end");
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 3 + int'(invert), "CNT_LOCK_LOSS at the end");
    reg_check(REG_STATUS, 32'h3, GAP_LOCK, "STATUS.SYNC at the end");
    free_frames(frames);
  endtask

  // Two slips one frame apart at M = 16: a late slip of 5 beats in LOCK, which sync follows from
  // FLYWHEEL into VERIFY, and a second slip of +second beats (negative early) at the same
  // codeword beat of the provisional codeword. Lock must be declared within two frame periods of
  // the first beat of the first whole marker after the second slip.
  task automatic test_gap_second_slip();
    localparam int FRAMES = 8;
    localparam int FIRST = 5;
    localparam int AT = 1900;
    top_frame               frames   [$];
    top_frame               expected [$];
    int                     kinds    [$];
    top_record              list     [$];
    sync_beat_t             seen     [$];
    int                     first    [FRAMES];
    int                     acquired [$];
    int                     missed   [$];
    job_t                   job;
    int                     second;
    int                     period;
    int                     marker;
    int                     cut;
    int                     slip_at;
    int unsigned            rises;
    int unsigned            count;
    longint unsigned        at;
    longint unsigned        start;
    longint unsigned        worst_clean;
    longint unsigned        worst_marker;
    string                  what;
    string                  shown;
    string                  trace;
    u_watchdog.set_limit(400_000);

    second = FIRST;
    void'($value$plusargs("second=%d", second));
    shown = (second < 0) ? $sformatf("%0d", second) : $sformatf("+%0d", second);
    what = $sformatf("slips of +%0d and %s beats one frame apart", FIRST, shown);
    period = frame_beats(MODE_M16);
    marker = marker_beats(MODE_M16);
    cut = marker + AT;
    job = make_job(8'h95, 3, 1, 16, 40, 0);
    for (int f = 0; f < FRAMES; f++) frames.push_back(new_frame(seed * 100 + 70 + f, 0, 0));

    // the input, both slips at codeword beat AT
    flywheel_stream.delete();
    for (int f = 0; f < FRAMES; f++) begin
      first[f] = flywheel_stream.size();
      if (f == 2 || f == 3) begin
        int shift;
        shift = (f == 2) ? FIRST : second;
        flywheel_feed(frames[f].h, 0, cut - 1);
        if (f == 3) slip_at = flywheel_stream.size();
        if (shift > 0) begin
          flywheel_silence(shift);
          flywheel_feed(frames[f].h, cut, period - 1);
        end else begin
          flywheel_feed(frames[f].h, cut - shift, period - 1);
        end
      end else begin
        flywheel_feed(frames[f].h, 0, period - 1);
      end
    end
    for (int f = 0; f < FRAMES; f++) acquired.push_back(first[f]);
    missed = '{first[3] - FIRST, first[3] + period};
    check(first[4] != first[3] + period, "testbench: no second slip");
    flywheel_check_input(acquired, missed);
    for (int b = first[2]; b < first[2] + period; b++) seen.push_back(flywheel_stream[b]);

    // records: the codeword across the first slip as the ingest took it, the codeword at the old
    // position lost, then frame 4's provisional codeword and the frames behind it
    for (int f = 0; f < FRAMES; f++) begin
      if (f == 2) begin
        expected.push_back(sync_seen_frame(seed * 100 + 70 + f, MODE_M16, seen));
        kinds.push_back(SYNC_RECORD_SEEN);
        expected.push_back(null);
        kinds.push_back(SYNC_RECORD_LOST);
      end else if (f != 3) begin
        expected.push_back(frames[f]);
        kinds.push_back(SYNC_RECORD_SENT);
      end
    end

    axi_random(100, 0, 0);
    u_slot_source.gap_percent = 0;
    setup_ring(16);
    set_sync(MODE_M16);
    push_job(job);
    reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_LOCK));
    reg_write(REG_CTRL, CTRL_ENABLE);
    fork
      ring_consumer();
    join_none
    start_consumer();
    feed_on = 1'b1;

    // in LOCK at frame 2's marker, the interrupt cleared before the first slip
    gap_wait_beats(first[2] + marker + LOCK_LATENCY + 20, at, what);
    check_eq(irq_rises, 1, $sformatf("%s: lock interrupts before the slips", what));
    reg_write(REG_IRQ_STATUS, 32'h3FFF);
    reg_check(REG_STATUS, 32'h3, GAP_LOCK, $sformatf("%s: STATUS.SYNC before the slips", what));
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 1, $sformatf("%s: CNT_LOCK before the slips", what));
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 0, $sformatf(
              "%s: CNT_LOCK_LOSS before the slips", what));
    check(slot_beats < first[2] + cut, $sformatf(
          "testbench, %s: the first slip came before the interrupt was cleared", what));
    rises = irq_rises;
    sync_poll_start();

    // the lock after the second slip
    start = cycle;
    while (irq_rises == rises && cycle - start < 5 * period) @(posedge clk);
    sync_poll_stop();
    trace = sync_state_trace();
    $display("%s: STATUS.SYNC %s", what, trace);
    check(irq_rises == rises + 1, $sformatf("%s: no lock after the slips", what));
    worst_clean = 0;
    worst_marker = 0;
    if (irq_rises == rises + 1) begin
      $display(
          "%s: lock %0d beats (%0.3f frame periods) from the first whole marker after the first slip",
          what, longint'(irq_rise_beats) - longint'(first[3]),
          real'(longint'(irq_rise_beats) - longint'(first[3])) / period);
      sync_lock_bound($sformatf("%s, from the second slip", what), period, slip_at, first[4],
                      worst_clean, worst_marker);
      sync_lock_summary($sformatf("after two slips one frame apart (%s)", shown), period,
                        worst_clean, worst_marker);
    end
    // A late second slip misses at the check beat, and SEARCH then lasts as many beats as the
    // slip and may fall between two reads. An early one moves VERIFY without leaving it.
    check((second > 0 && trace == "LOCK FLYWHEEL VERIFY SEARCH VERIFY LOCK") ||
            trace == "LOCK FLYWHEEL VERIFY LOCK", $sformatf("%s: STATUS.SYNC went %s", what, trace));
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 2, $sformatf("%s: CNT_LOCK", what));
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 1 + int'(invert), $sformatf(
              "%s: CNT_LOCK_LOSS", what));
    reg_check(REG_IRQ_STATUS, 32'((1 << IRQ_LOCK) | (1 << IRQ_LOSS) | (1 << IRQ_DROP)),
              32'((1 << IRQ_LOCK) | (1 << IRQ_LOSS)), $sformatf("%s: IRQ_STATUS", what));

    feed_wait_empty(4 * period);
    drain_records(300_000, count);
    consumer_stop();
    check_sequence(0, 0, count, list);
    sync_check_records(list, kinds, expected, frames, job, what);
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, "CNT_DROP_CW");
    reg_check(REG_CNT_RECORDS, 32'hFFFF_FFFF, count, "CNT_RECORDS");
    reg_check(REG_STATUS, 32'h3, GAP_LOCK, "STATUS.SYNC at the end");
    free_frames(frames);
    apz_m_free(expected[2].h);
  endtask
