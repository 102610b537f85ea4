  // how frame 6's provisional codeword, or the codeword of a false hit, is discarded
  localparam int DISCARD_MOVE = 0;
  localparam int DISCARD_MISS = 1;
  localparam int DISCARD_REVERT = 2;

  // marker pulses of a copy that starts the given number of beats ahead of a frame's marker, added
  // to the last beats of the frame ahead and to the frame's own marker beats
  function automatic void discard_plant_copy(input int ahead, input int h, input int early);
    int period;
    int marker;
    period = apz_m_frame_beats(h);
    marker = apz_m_marker_beats(h);
    for (int b = 0; b < marker; b++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (apz_m_tx_count(h, b, lane, PULSE) == 0) continue;
        if (b < early) apz_m_set_rx(ahead, period - early + b, lane, PULSE, 0);
        else apz_m_set_rx(h, b - early, lane, PULSE, 0);
      end
    end
  endfunction

  // MARKER_BEAT values read in order, each change kept once, where the value of a short VERIFY
  // may fall between two reads and must otherwise come right after the value at its index
  function automatic void discard_check_markers(ref logic [31:0] expected[$],
                                                input logic [31:0] transient, input int after,
                                                input string what);
    logic [31:0] reads[$];
    foreach (apb_log[i]) begin
      if (apb_log[i].write || apb_log[i].addr != GAP_REG_MARKER_BEAT) continue;
      if (apb_log[i].data == 0 && reads.size() == 0) continue;
      if (reads.size() == 0 || reads[$] != apb_log[i].data) reads.push_back(apb_log[i].data);
    end
    for (int i = 0; i < reads.size(); i++) begin
      if (reads[i] != transient) continue;
      check(i == after + 1, $sformatf("%s: MARKER_BEAT of the false hit read as value %0d", what,
                                      i));
      reads.delete(i);
      break;
    end
    check_eq(reads.size(), expected.size(), $sformatf("%s: MARKER_BEAT values read", what));
    foreach (expected[i]) begin
      if (i >= reads.size()) break;
      check(reads[i] == expected[i], $sformatf(
            "%s: MARKER_BEAT value %0d read 0x%05h, expected 0x%05h", what, i, reads[i],
            expected[i]));
    end
  endfunction

  // Clean M = 16 frames back to back into a ring of two entries that software leaves unread, one
  // job with a limit of 2, early stopping and a count of 0, at rate 1/2 or, with +rate=1, 2/3.
  // Codeword 0's record fills the ring, the decoder takes codewords 1 to 3, and codewords 4 and 5
  // wait in two buffers. +slip=k silent beats ahead of frame 6 make a late slip, so the codeword
  // that FLYWHEEL starts at the old position in the third buffer ends with SYNC_LOST at frame 6's
  // hit and gives that buffer to frame 6's provisional codeword, with three codewords waiting.
  // With +kind=move +shift=j beats are taken out of frame 6's codeword, and with +kind=miss j
  // silent beats are put into it. Either discards frame 6's codeword at once, so frame 7's is
  // stored, committed at frame 8's marker as SEQ 7, and frame 8's finds four codewords waiting and
  // is dropped. With +kind=revert frame 6's codeword is committed at frame 7's marker and frame 7's
  // is dropped. One entry read lets the decoder take codeword 4, a copy of the marker j beats
  // ahead of frame 8's marker enters VERIFY, and frame 8's marker returns to LOCK and discards the
  // copy's codeword, so frame 8's is stored as SEQ 8. Every entry is read after frame 8's marker,
  // and frames 9 and 10 are accepted.
  task automatic test_discard();
    localparam int FRAMES = 11;
    localparam int SLIPPED = 6;
    localparam int LIMIT = 2;
    top_frame               frames         [$];
    top_frame               expected       [$];
    int                     kinds          [$];
    int                     frame_of       [$];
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
    int                     kind;
    int                     rate;
    int                     slip;
    int                     shift;
    int                     period;
    int                     marker;
    int                     codeword;
    int                     cut;
    int                     copy;
    int                     dropped;
    int                     good;
    int unsigned            count;
    logic            [31:0] data;
    longint unsigned        at;
    bit                     revert;
    bit                     trace_ok;
    string                  kind_name;
    string                  name;
    string                  what;
    string                  trace;

    kind_name = "move";
    rate = RATE_12;
    slip = 2;
    void'($value$plusargs("kind=%s", kind_name));
    case (kind_name)
      "move": kind = DISCARD_MOVE;
      "miss": kind = DISCARD_MISS;
      "revert": kind = DISCARD_REVERT;
      default: begin
        fail($sformatf("testbench: discard kind %s", kind_name));
        return;
      end
    endcase
    revert = kind == DISCARD_REVERT;
    shift = revert ? 16 : 1;
    void'($value$plusargs("rate=%d", rate));
    void'($value$plusargs("slip=%d", slip));
    void'($value$plusargs("shift=%d", shift));
    check(rate == RATE_12 || rate == RATE_23, $sformatf("testbench: rate %0d", rate));
    check(slip >= 2 && slip <= 30, $sformatf("testbench: slip of %0d beats outside 2 to 30", slip));
    case (kind)
      DISCARD_MOVE: begin
        check(shift >= 1 && shift <= 20, $sformatf("testbench: %0d beats taken out", shift));
        name = $sformatf("frame 7 %0d beats early", shift);
      end
      DISCARD_MISS: begin
        check(shift >= 1 && shift <= 8, $sformatf("testbench: %0d beats put in", shift));
        name = $sformatf("frame 7 %0d beats late", shift);
      end
      default: begin
        check(shift >= 1 && shift < 32, $sformatf("testbench: copy %0d beats early", shift));
        name = $sformatf("false hit %0d beats ahead of frame 8", shift);
      end
    endcase
    what = $sformatf("%s, slip +%0d, %s", mode_name(MODE_M16, rate), slip, name);
    period = frame_beats(MODE_M16);
    marker = marker_beats(MODE_M16);
    codeword = codeword_beats(MODE_M16);
    check_eq(period, verify_spec_period(MODE_M16), "frame period of the model");
    check_eq(codeword, 3_780, "codeword beats of the model at M = 16");
    u_watchdog.set_limit(400_000);
    job = make_job(8'hD3, LIMIT, 1, sync_scale(MODE_M16), 40, 0, MODE_M16, rate);

    // records: codewords 0 to 5, the one ended by the slip, then the codewords that are stored
    for (int f = 0; f < FRAMES; f++)
      frames.push_back(new_frame(seed * 100 + 90 + f, 0, 0, MODE_M16, rate));
    dropped = revert ? 7 : 8;
    for (int f = 0; f < FRAMES; f++) begin
      if (f == SLIPPED) begin
        expected.push_back(null);
        kinds.push_back(SYNC_RECORD_LOST);
        frame_of.push_back(-1);
        if (!revert) continue;
      end
      if (f == dropped) continue;
      frames[f].decode(job);
      check(frames[f].crc, $sformatf("input: clean frame %0d fails its CRC in the model", f));
      expected.push_back(frames[f]);
      kinds.push_back(SYNC_RECORD_SENT);
      frame_of.push_back(f);
    end
    if (revert) discard_plant_copy(frames[7].h, frames[8].h, shift);

    // the input: k silent beats ahead of frame 6, and j beats out of or into its codeword
    cut = marker + codeword / 2;
    flywheel_stream.delete();
    for (int f = 0; f < FRAMES; f++) begin
      if (f == SLIPPED) flywheel_silence(slip);
      first.push_back(flywheel_stream.size());
      if (f == SLIPPED && !revert) begin
        flywheel_feed(frames[f].h, 0, cut - 1);
        if (kind == DISCARD_MOVE) begin
          flywheel_feed(frames[f].h, cut + shift, period - 1);
        end else begin
          flywheel_silence(shift);
          flywheel_feed(frames[f].h, cut, period - 1);
        end
      end else begin
        flywheel_feed(frames[f].h, 0, period - 1);
      end
    end
    copy = first[8] - shift;
    case (kind)
      DISCARD_MOVE: check_eq(first[7], first[SLIPPED] + period - shift, "input: frame 7's marker");
      DISCARD_MISS: check_eq(first[7], first[SLIPPED] + period + shift, "input: frame 7's marker");
      default: check_eq(first[8], first[SLIPPED] + 2 * period, "input: frame 8's marker");
    endcase
    foreach (first[f]) acquired.push_back(first[f]);
    if (revert) acquired.push_back(copy);
    missed.push_back(SLIPPED * period);
    if (!revert) missed.push_back(first[SLIPPED] + period);
    verify_check_input(MODE_M16, acquired, missed);

    // the hits that sync acts on, and the states between them
    foreach (first[f]) marker_expected.push_back(gap_marker_beat(first[f]));
    case (kind)
      DISCARD_MOVE: begin
        states = '{SYNC_STATE_SEARCH, SYNC_STATE_VERIFY, SYNC_STATE_LOCK, SYNC_STATE_FLYWHEEL,
                   SYNC_STATE_VERIFY, SYNC_STATE_LOCK};
        optional = '{0, 0, 0, slip < 16, 0, 0};
        loss_states = '{0, 0, 0, 0, 1, 1};
        lock_states = '{0, 0, 1, 1, 1, 2};
      end
      DISCARD_MISS: begin
        states = '{SYNC_STATE_SEARCH, SYNC_STATE_VERIFY, SYNC_STATE_LOCK, SYNC_STATE_FLYWHEEL,
                   SYNC_STATE_VERIFY, SYNC_STATE_SEARCH, SYNC_STATE_VERIFY, SYNC_STATE_LOCK};
        optional = '{0, 0, 0, slip < 16, 0, 1, 0, 0};
        loss_states = '{0, 0, 0, 0, 1, 1, 1, 1};
        lock_states = '{0, 0, 1, 1, 1, 1, 1, 2};
      end
      default: begin
        states = '{SYNC_STATE_SEARCH, SYNC_STATE_VERIFY, SYNC_STATE_LOCK, SYNC_STATE_FLYWHEEL,
                   SYNC_STATE_VERIFY, SYNC_STATE_LOCK, SYNC_STATE_VERIFY, SYNC_STATE_LOCK};
        optional = '{0, 0, 0, slip < 16, 0, 0, 1, 0};
        loss_states = '{0, 0, 0, 0, 1, 1, 1, 1};
        lock_states = '{0, 0, 1, 1, 1, 2, 2, 2};
      end
    endcase

    axi_random(100, 0, 0);
    u_slot_source.gap_percent = 0;
    setup_ring(2);
    reg_check(REG_SYNC_ACQ, 32'hFFFF_FFFF, SYNC_ACQ_RESET, "SYNC_ACQ at its reset value");
    reg_check(REG_SYNC_LOCK, 32'hFFFF_FFFF, SYNC_LOCK_RESET, "SYNC_LOCK at its reset value");
    reg_check(REG_SYNC_CFG, 32'hFFFF_FFFF, SYNC_CFG_RESET, "SYNC_CFG at its reset value");
    push_job(job);
    reg_write(REG_CTRL, CTRL_ENABLE);
    fork
      ring_consumer();
      verify_count_gaps(flywheel_stream.size());
    join_none
    flywheel_poll_start();
    feed_on = 1'b1;

    // codeword 0's record fills the ring, and codewords 4 and 5 wait in two buffers
    gap_wait_beats(SLIPPED * period - 300, at, what);
    reg_check(REG_STATUS, 32'h3, GAP_LOCK, $sformatf("%s: STATUS.SYNC ahead of the slip", what));
    reg_check(REG_NEXT_SEQ, 32'hFFFF, SLIPPED, $sformatf("%s: NEXT_SEQ ahead of the slip", what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, $sformatf("%s: CNT_DROP_CW ahead of the slip",
                                                           what));
    reg_check(REG_RING_WR_IDX, 32'hFFFF, 1, $sformatf("%s: RING_WR_IDX ahead of the slip", what));
    check_eq(records_valid(), 1, $sformatf("%s: records ahead of the slip", what));
    check(slot_beats < SLIPPED * period, $sformatf(
          "testbench, %s: frame 6's expected position came before the reads", what));

    // VERIFY at frame 6's marker: the codeword at the old position accepted and ended, and frame
    // 6's provisional codeword stored in its buffer
    gap_wait_beats(first[SLIPPED] + marker + 40, at, what);
    reg_check(REG_STATUS, 32'h3, GAP_VERIFY, $sformatf("%s: STATUS.SYNC after frame 6's marker",
                                                       what));
    reg_check(REG_NEXT_SEQ, 32'hFFFF, SLIPPED + 1, $sformatf(
              "%s: NEXT_SEQ after frame 6's marker (the codeword ended by the slip)", what));
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 1, $sformatf(
              "%s: CNT_LOCK_LOSS after frame 6's marker", what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, $sformatf(
              "%s: CNT_DROP_CW after frame 6's marker (its provisional codeword dropped)", what));
    reg_check(REG_IRQ_STATUS, 32'((1 << IRQ_LOSS) | (1 << IRQ_DROP)), 32'(1 << IRQ_LOSS),
              $sformatf("%s: IRQ_STATUS.LOSS and DROP after frame 6's marker", what));
    reg_write(REG_IRQ_STATUS, 32'h3FFF);
    check(slot_beats < first[7], $sformatf(
          "testbench, %s: frame 7's marker came before the reads of VERIFY", what));

    if (!revert) begin
      // frame 6's codeword discarded at frame 7's hit or at the miss, so that three codewords
      // wait and frame 7's provisional codeword is stored in the buffer given back
      gap_wait_beats(first[7] + marker + 40, at, what);
      reg_check(REG_STATUS, 32'h3, GAP_VERIFY, $sformatf(
                "%s: STATUS.SYNC after frame 7's marker", what));
      reg_check(REG_NEXT_SEQ, 32'hFFFF, SLIPPED + 1, $sformatf(
                "%s: NEXT_SEQ after frame 7's marker", what));
      reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, $sformatf(
                "%s: CNT_DROP_CW after frame 7's marker (its provisional codeword dropped)", what));
      reg_check(REG_CNT_DROP_BEAT, 32'hFFFF_FFFF, 0, $sformatf(
                "%s: CNT_DROP_BEAT after frame 7's marker", what));
      reg_check(REG_IRQ_STATUS, 32'((1 << IRQ_LOSS) | (1 << IRQ_DROP)), 0, $sformatf(
                "%s: IRQ_STATUS.LOSS and DROP after frame 7's marker", what));
      reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 1, $sformatf(
                "%s: CNT_LOCK_LOSS after frame 7's marker", what));
      check(slot_beats < first[8], $sformatf(
            "testbench, %s: frame 8's marker came before the reads of VERIFY", what));
    end else begin
      // frame 6's codeword committed as SEQ 7 and frame 7's dropped with four waiting
      gap_wait_beats(first[7] + marker + 12, at, what);
      reg_check(REG_STATUS, 32'h3, GAP_LOCK, $sformatf("%s: STATUS.SYNC after frame 7's marker",
                                                       what));
      reg_check(REG_NEXT_SEQ, 32'hFFFF, SLIPPED + 2, $sformatf(
                "%s: NEXT_SEQ after frame 7's marker (frame 6 committed)", what));
      reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 1, $sformatf(
                "%s: CNT_DROP_CW after frame 7's marker (frame 7's codeword)", what));
      reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_DROP), 32'(1 << IRQ_DROP), $sformatf(
                "%s: IRQ_STATUS.DROP after frame 7's marker", what));
      reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 2, $sformatf("%s: CNT_LOCK after frame 7's marker",
                                                          what));
      reg_write(REG_IRQ_STATUS, 32'h3FFF);

      // One entry read gives one more record, after which the decoder takes codeword 4 and
      // decodes it within the codeword that is dropped, so three codewords wait and a buffer is
      // free when the copy comes.
      ring_rd = (ring_rd + 1) % ring_entries;
      reg_write(REG_RING_RD_IDX, ring_rd);
      wait_records(2, 4_000, $sformatf("%s: one entry read", what));
      gap_wait_beats(copy - 100, at, what);
      check_eq(records_valid(), 2, $sformatf("%s: records ahead of the copy", what));
      reg_check(REG_RING_WR_IDX, 32'hFFFF, 0, $sformatf("%s: RING_WR_IDX ahead of the copy", what));
      reg_check(REG_STATUS, 32'h3, GAP_LOCK, $sformatf("%s: STATUS.SYNC ahead of the copy", what));
      reg_check(REG_NEXT_SEQ, 32'hFFFF, SLIPPED + 2, $sformatf("%s: NEXT_SEQ ahead of the copy",
                                                               what));
      reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 1, $sformatf("%s: CNT_DROP_CW ahead of the copy",
                                                             what));
      check(slot_beats < copy, $sformatf("testbench, %s: the copy came before the reads", what));
    end

    // frame 8's marker: the codeword of frame 7 committed and frame 8's dropped, or after the
    // revert frame 8's stored in the buffer that the copy's codeword gave back
    gap_wait_beats(first[8] + marker + 12, at, what);
    reg_check(REG_STATUS, 32'h3, GAP_LOCK, $sformatf("%s: STATUS.SYNC after frame 8's marker",
                                                     what));
    reg_check(REG_NEXT_SEQ, 32'hFFFF, revert ? SLIPPED + 3 : SLIPPED + 2, $sformatf(
              "%s: NEXT_SEQ after frame 8's marker", what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 1, $sformatf(
              "%s: CNT_DROP_CW after frame 8's marker (frame %0d's codeword)", what, dropped));
    reg_check(REG_IRQ_STATUS, 32'((1 << IRQ_LOSS) | (1 << IRQ_DROP)),
              revert ? 32'h0 : 32'(1 << IRQ_DROP), $sformatf(
              "%s: IRQ_STATUS.LOSS and DROP after frame 8's marker", what));
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 2, $sformatf("%s: CNT_LOCK after frame 8's marker",
                                                        what));
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 1, $sformatf(
              "%s: CNT_LOCK_LOSS after frame 8's marker", what));
    check(slot_beats < first[8] + marker + 200, $sformatf(
          "testbench, %s: frame 8's marker read late", what));

    // every entry read from here on
    reg_read(REG_RING_WR_IDX, data);
    ring_rd = data[15:0];
    reg_write(REG_RING_RD_IDX, ring_rd);
    start_consumer();

    // the dropped codeword counted whole, and nothing more dropped ahead of frame 9's codeword
    gap_wait_beats(first[9] + 12, at, what);
    reg_check(REG_CNT_DROP_BEAT, 32'hFFFF_FFFF, codeword, $sformatf(
              "%s: CNT_DROP_BEAT ahead of frame 9's codeword", what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 1, $sformatf(
              "%s: CNT_DROP_CW ahead of frame 9's codeword", what));
    check(slot_beats < first[9] + marker, $sformatf(
          "testbench, %s: drop counters read after frame 9's marker", what));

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
    if (revert) discard_check_markers(marker_expected, gap_marker_beat(copy), 7, what);
    else flywheel_check_markers(marker_expected, what);

    // one record for each accepted codeword, in order, each with the bytes of its own frame
    check_sequence(0, 0, kinds.size(), list);
    sync_check_records(list, kinds, expected, frames, job, what);
    foreach (list[i]) begin
      if (i >= frame_of.size()) break;
      if (frame_of[i] < 0)
        check_eq(list[i].flags(), 32'(1 << SYNC_FLAG_LOST), $sformatf(
                 "%s: FLAGS of SEQ %0d, ended by the slip", what, i));
      else
        check_eq(match_frame(list[i], frames, 0), frame_of[i], $sformatf(
                 "%s: frame of the bytes of SEQ %0d (frame %0d expected)", what, i, frame_of[i]));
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
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 1, $sformatf("%s: CNT_DROP_CW at the end", what));
    reg_check(REG_CNT_DROP_BEAT, 32'hFFFF_FFFF, codeword, $sformatf(
              "%s: CNT_DROP_BEAT at the end", what));
    if (revert)
      reg_check(REG_IRQ_STATUS, 32'((1 << IRQ_LOSS) | (1 << IRQ_DROP)), 0, $sformatf(
                "%s: IRQ_STATUS.LOSS and DROP at the end", what));
    else
      reg_check(REG_IRQ_STATUS, 32'((1 << IRQ_LOCK) | (1 << IRQ_LOSS) | (1 << IRQ_DROP)),
                32'((1 << IRQ_LOCK) | (1 << IRQ_DROP)), $sformatf("%s: IRQ_STATUS at the end",
                                                                  what));
    reg_check(REG_STATUS, 32'h3, GAP_LOCK, $sformatf("%s: STATUS.SYNC at the end", what));
    free_frames(frames);
  endtask
