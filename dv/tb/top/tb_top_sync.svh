  // sync states as STATUS.SYNC reads them
  localparam int SYNC_STATE_SEARCH = 0;
  localparam int SYNC_STATE_VERIFY = 1;
  localparam int SYNC_STATE_LOCK = 2;
  localparam int SYNC_STATE_FLYWHEEL = 3;
  localparam int unsigned SYNC_FLAG_LOST = 7;

  // expected record kinds
  localparam int SYNC_RECORD_SENT = 0;
  localparam int SYNC_RECORD_SEEN = 1;
  localparam int SYNC_RECORD_LOST = 2;

  // LLR scale of the clean test jobs: at M = 128 the model needs 4.0 a photon to pass a clean
  // codeword with a pulse count of 2, and fails it at 2.0
  function automatic int sync_scale(input int mode);
    return (mode == MODE_M128) ? 32 : 16;
  endfunction

  // one beat of the slot stream: a beat of a model frame, or silence when h is negative
  typedef struct {
    int h;
    int beat;
  } sync_beat_t;

  // STATUS.SYNC sampled over APB, each change kept once
  bit sync_poll_on = 1'b0;
  bit sync_poll_busy = 1'b0;
  int sync_states[$];
  bit sync_watch_ready = 1'b0;

  task automatic sync_poll();
    logic [31:0] data;
    while (sync_poll_on) begin
      reg_read(REG_STATUS, data);
      if (sync_states.size() == 0 || sync_states[$] != int'(data[1:0]))
        sync_states.push_back(int'(data[1:0]));
      wait_cycles(2);
    end
    sync_poll_busy = 1'b0;
  endtask

  task automatic sync_poll_start();
    sync_states.delete();
    sync_poll_on = 1'b1;
    sync_poll_busy = 1'b1;
    fork
      sync_poll();
    join_none
  endtask

  task automatic sync_poll_stop();
    logic [31:0] data;
    sync_poll_on = 1'b0;
    while (sync_poll_busy) @(posedge clk);
    reg_read(REG_STATUS, data);
    if (sync_states.size() == 0 || sync_states[$] != int'(data[1:0]))
      sync_states.push_back(int'(data[1:0]));
  endtask

  function automatic string sync_state_name(input int state);
    case (state)
      SYNC_STATE_SEARCH: return "SEARCH";
      SYNC_STATE_VERIFY: return "VERIFY";
      SYNC_STATE_LOCK: return "LOCK";
      default: return "FLYWHEEL";
    endcase
  endfunction

  function automatic string sync_state_trace();
    string text;
    text = "";
    foreach (sync_states[i]) text = {text, (i == 0) ? "" : " ", sync_state_name(sync_states[i])};
    return text;
  endfunction

  // waits until a beat of a feed item has been taken
  task automatic sync_wait_item_beat(input int item, input int beat, input longint unsigned timeout,
                                     input string what);
    longint unsigned start;
    start = cycle;
    while ((feed_item_start.size() <= item || slot_beats < feed_item_start[item] + beat) &&
           cycle - start < timeout)
      @(posedge clk);
    check(feed_item_start.size() > item && slot_beats >= feed_item_start[item] + beat, $sformatf(
          "%s: beat %0d of input item %0d not taken in %0d cycles", what, beat, item, timeout));
  endtask

  function automatic void sync_feed_part(input int h, input int first, input int last);
    feed_item_t item;
    item.h = h;
    item.start = first;
    item.beats = last + 1;
    feed_q.push_back(item);
  endfunction

  function automatic int sync_count(input sync_beat_t beat, input int lane);
    return (beat.h < 0) ? 0 : apz_m_rx_count(beat.h, beat.beat, lane);
  endfunction

  function automatic int sync_erased(input sync_beat_t beat, input int lane);
    return (beat.h < 0) ? 0 : apz_m_rx_erased(beat.h, beat.beat, lane);
  endfunction

  // marker correlation H of a stream with the marker starting at beat first
  function automatic int sync_hits(ref sync_beat_t stream[$], input int first, input int mode);
    int hits;
    int symbol_beats;
    hits = 0;
    symbol_beats = marker_beats(mode) / MARKER_SYMS;
    for (int j = 0; j < MARKER_SYMS; j++) begin
      int slot;
      int beat;
      slot = apz_m_marker_slot(mode + 4, j);
      beat = first + j * symbol_beats + slot / LANES;
      if (first < 0 || beat >= stream.size()) continue;
      if (sync_count(stream[beat], slot % LANES) != 0 && sync_erased(stream[beat], slot % LANES) == 0)
        hits++;
    end
    return hits;
  endfunction

  // a model frame whose received beats are the first frame period of a stream
  function automatic top_frame sync_seen_frame(input int frame_seed, input int mode,
                                               ref sync_beat_t stream[$]);
    top_frame frame;
    frame = new_frame(frame_seed, 0, 0, mode);
    for (int b = 0; b < frame.shape.frame_beats; b++) begin
      for (int lane = 0; lane < LANES; lane++)
        apz_m_set_rx(frame.h, b, lane, sync_count(stream[b], lane), sync_erased(stream[b], lane));
    end
    return frame;
  endfunction

  // records against a list of expected kinds; a good record must carry a frame that was sent
  function automatic void sync_check_records(ref top_record list[$], ref int kinds[$],
                                             ref top_frame expected[$], ref top_frame sent[$],
                                             input job_t job, input string what);
    check_eq(list.size(), kinds.size(), $sformatf("%s: records against the codewords accepted",
                                                  what));
    foreach (list[i]) begin
      string name;
      name = $sformatf("%s seq %0d", what, i);
      if (list[i].flag(F_GOOD))
        check(match_frame(list[i], sent, 0) >= 0 && list[i].flag(F_CRC_OK), $sformatf(
              "%s: good record whose bytes match no frame sent, or without CRC_OK", name));
      if (i >= kinds.size()) continue;
      case (kinds[i])
        SYNC_RECORD_LOST: begin
          logic [7:0] status[STATUS_BYTES];
          expected_status(job, i, 0, 1'b0, 0, 32'(1 << SYNC_FLAG_LOST), 1'b0, status);
          compare_status(list[i], status, $sformatf("%s (sync lost)", name));
        end
        SYNC_RECORD_SEEN: begin
          check_decoded(list[i], expected[i], job, i, $sformatf("%s (codeword across the slip)",
                                                                 name));
        end
        default: begin
          check_decoded(list[i], expected[i], job, i, name);
          check(list[i].flag(F_GOOD), $sformatf("%s: clean codeword not good", name));
        end
      endcase
    end
  endfunction

  // frames of clean input count from the first one whose marker is whole, so the lock interrupt
  // must rise by the last beat of the second such frame, and a partial frame ahead of it is only
  // reported
  function automatic void sync_lock_bound(input string what, input int period,
                                          input longint unsigned clean_start,
                                          input longint unsigned first_marker,
                                          inout longint unsigned worst_clean,
                                          inout longint unsigned worst_marker);
    longint from_clean;
    longint from_marker;
    from_clean = longint'(irq_rise_beats) - longint'(clean_start);
    from_marker = longint'(irq_rise_beats) - longint'(first_marker);
    $display("%s: lock %0d beats (%0.3f frame periods) from the first clean beat, %0d beats (%0.3f) from the first whole marker",
             what, from_clean, real'(from_clean) / period, from_marker, real'(from_marker) / period);
    check(from_clean > 0 && first_marker >= clean_start, $sformatf(
          "%s: lock before the clean input, or the first whole marker placed before it", what));
    check(from_marker <= 2 * period, $sformatf(
          "%s: lock %0d beats from the first whole marker of clean input, after the last beat of the second complete codeword (%0d)",
          what, from_marker, 2 * period));
    if (from_clean > 0 && longint'(worst_clean) < from_clean) worst_clean = from_clean;
    if (from_marker > 0 && longint'(worst_marker) < from_marker) worst_marker = from_marker;
  endfunction

  function automatic void sync_lock_summary(input string what, input int period,
                                            input longint unsigned worst_clean,
                                            input longint unsigned worst_marker);
    $display("MEASURED lock regain %s: %0.3f frame periods from the first whole marker of clean input, %0.3f from the first clean beat, at worst (target 2 from the first whole marker)",
             what, real'(worst_marker) / period, real'(worst_clean) / period);
  endfunction

  // slips of the slot timing in LOCK: each case slips inside codeword A, which is followed by B
  task automatic sync_slip(input int mode, ref int slips[$], ref int positions[$]);
    localparam int LIMIT = 3;
    top_frame        sent          [$];
    top_frame        expected      [$];
    int              kinds         [$];
    top_record       list          [$];
    int              first_item    [$];
    int              a_record      [$];
    int              slip_at       [$];
    int              period;
    int              marker;
    int              codeword;
    int              cases;
    int              item;
    int unsigned     count;
    longint unsigned start;
    longint unsigned worst_clean;
    longint unsigned worst_marker;
    logic     [31:0] lock_base;
    logic     [31:0] loss_base;
    job_t            job;
    period = frame_beats(mode);
    marker = marker_beats(mode);
    codeword = codeword_beats(mode);
    cases = slips.size();
    u_watchdog.set_limit(64'(cases * 2 + 6) * 64'(period) * 2 + 200_000);
    job = make_job(8'h91, LIMIT, 1, sync_scale(mode), 40, 0, mode);

    // input: two frames to lock, then A and B for every case, then one frame to commit the last B
    item = 0;
    for (int i = 0; i < 2; i++) begin
      sent.push_back(new_frame(seed * 100 + sent.size(), 0, 0, mode));
      feed_frame(sent[$].h);
      expected.push_back(sent[$]);
      kinds.push_back(SYNC_RECORD_SENT);
      item++;
    end
    for (int c = 0; c < cases; c++) begin
      sync_beat_t stream[$];
      sync_beat_t beat;
      top_frame   frame_a;
      top_frame   frame_b;
      int         slip;
      int         cut;
      int         seed_a;
      slip = slips[c];
      cut = marker + positions[c];
      seed_a = seed * 100 + sent.size();
      frame_a = new_frame(seed_a, 0, 0, mode);
      frame_b = new_frame(seed * 100 + sent.size() + 1, 0, 0, mode);
      sent.push_back(frame_a);
      sent.push_back(frame_b);

      // A up to the cut, then beats dropped or silence inserted, the rest of A, then B
      first_item.push_back(item);
      sync_feed_part(frame_a.h, 0, cut - 1);
      item++;
      if (slip < 0) begin
        sync_feed_part(frame_a.h, cut - slip, period - 1);
        item++;
      end else begin
        feed_silence(slip);
        sync_feed_part(frame_a.h, cut, period - 1);
        item += 2;
      end
      feed_frame(frame_b.h);
      item++;
      slip_at.push_back(cut);

      // the beats the ingest takes from A's marker on
      for (int b = 0; b < cut; b++) begin
        beat.h = frame_a.h;
        beat.beat = b;
        stream.push_back(beat);
      end
      for (int b = 0; b < slip; b++) begin
        beat.h = -1;
        beat.beat = 0;
        stream.push_back(beat);
      end
      for (int b = (slip < 0) ? cut - slip : cut; b < period; b++) begin
        beat.h = frame_a.h;
        beat.beat = b;
        stream.push_back(beat);
      end
      for (int b = 0; b < period; b++) begin
        beat.h = frame_b.h;
        beat.beat = b;
        stream.push_back(beat);
      end

      // the expected marker misses, and only B's marker reaches the acquisition threshold
      check(sync_hits(stream, period, mode) < lock_threshold(mode), $sformatf(
            "input, slip %0d: the expected position still hits (%0d)", slip,
            sync_hits(stream, period, mode)));
      check(sync_hits(stream, period + slip, mode) >= acq_threshold(mode), $sformatf(
            "input, slip %0d: B's marker below the acquisition threshold", slip));
      for (int s = period - marker; s <= period + marker / 2; s++) begin
        if (s != period + slip && sync_hits(stream, s, mode) >= acq_threshold(mode))
          fail($sformatf("input, slip %0d: a second acquisition hit at beat %0d", slip, s));
      end

      // records: A as the ingest took it, the codeword started in FLYWHEEL, then B
      a_record.push_back(kinds.size());
      expected.push_back(sync_seen_frame(seed_a, mode, stream));
      kinds.push_back(SYNC_RECORD_SEEN);
      if (slip > 1) begin
        expected.push_back(null);
        kinds.push_back(SYNC_RECORD_LOST);
      end
      expected.push_back(frame_b);
      kinds.push_back(SYNC_RECORD_SENT);
    end
    sent.push_back(new_frame(seed * 100 + sent.size(), 0, 0, mode));
    feed_frame(sent[$].h);
    expected.push_back(sent[$]);
    kinds.push_back(SYNC_RECORD_SENT);

    axi_random(100, 0, 0);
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
    feed_on = 1'b1;

    worst_clean = 0;
    worst_marker = 0;
    for (int c = 0; c < cases; c++) begin
      int              slip_item;
      int              b_item;
      int unsigned     rises;
      longint unsigned slip_start;
      string           trace;
      string           what;
      what = $sformatf("M = %0d slip %s%0d", ppm_order(mode), (slips[c] > 0) ? "+" : "", slips[c]);
      slip_item = first_item[c] + 1;
      b_item = first_item[c] + ((slips[c] < 0) ? 2 : 3);

      // in LOCK at A's marker, counters and interrupt taken before the slip
      sync_wait_item_beat(first_item[c], marker + LOCK_LATENCY + 20, 4 * period, what);
      check_eq(irq_rises, c + 1, $sformatf("%s: lock interrupts before the slip", what));
      reg_write(REG_IRQ_STATUS, 32'h1FFF);
      reg_read(REG_CNT_LOCK, lock_base);
      reg_read(REG_CNT_LOCK_LOSS, loss_base);
      reg_check(REG_STATUS, 32'h3, SYNC_STATE_LOCK, $sformatf("%s: STATUS.SYNC before the slip",
                                                              what));
      rises = irq_rises;
      sync_poll_start();
      check(feed_item_start.size() <= slip_item, $sformatf(
            "testbench, %s: the slip came before the counters were read", what));
      while (feed_item_start.size() <= slip_item) @(posedge clk);
      slip_start = feed_item_start[slip_item];

      start = cycle;
      while (irq_rises == rises && cycle - start < 4 * period) @(posedge clk);
      sync_poll_stop();
      trace = sync_state_trace();
      check(irq_rises != rises, $sformatf("%s: no lock after the slip", what));
      check(feed_item_start.size() > b_item, $sformatf("%s: lock before B's marker", what));
      if (feed_item_start.size() > b_item)
        sync_lock_bound($sformatf("%s at codeword beat %0d", what, positions[c]), period,
                        slip_start, feed_item_start[b_item], worst_clean, worst_marker);
      $display("%s: STATUS.SYNC %s", what, trace);
      if (slips[c] < 0)
        check(trace == "LOCK VERIFY LOCK", $sformatf("%s: STATUS.SYNC went %s", what, trace));
      else
        check(trace == "LOCK VERIFY LOCK" || trace == "LOCK FLYWHEEL VERIFY LOCK", $sformatf(
              "%s: STATUS.SYNC went %s", what, trace));

      // one loss and one lock counted, nothing dropped
      reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, lock_base + 1, $sformatf("%s: CNT_LOCK", what));
      reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, loss_base + 1, $sformatf("%s: CNT_LOCK_LOSS",
                                                                          what));
      reg_check(REG_IRQ_STATUS, 32'((1 << IRQ_LOCK) | (1 << IRQ_LOSS) | (1 << IRQ_DROP)),
                32'((1 << IRQ_LOCK) | (1 << IRQ_LOSS)), $sformatf("%s: IRQ_STATUS", what));
    end

    feed_wait_empty(4 * period);
    drain_records(300_000, count);
    consumer_stop();
    check_sequence(0, 0, count, list);
    sync_check_records(list, kinds, expected, sent, job, $sformatf("M = %0d", ppm_order(mode)));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, "CNT_DROP_CW");
    reg_check(REG_CNT_RECORDS, 32'hFFFF_FFFF, count, "CNT_RECORDS");
    reg_check(REG_STATUS, 32'h3, SYNC_STATE_LOCK, "STATUS.SYNC at the end");

    // first good record from A on, counted in frames after A
    for (int c = 0; c < cases; c++) begin
      int first_good;
      int frames_after;
      int slip;
      slip = slips[c];
      first_good = -1;
      for (int i = a_record[c]; i < list.size(); i++) begin
        if (list[i].flag(F_GOOD) && match_frame(list[i], sent, 0) >= 0) begin
          first_good = i;
          break;
        end
      end
      check(first_good >= 0, $sformatf("slip %0d: no good codeword after the slip", slip));
      if (first_good < 0) continue;
      frames_after = match_frame(list[first_good], sent, 0) - (2 + 2 * c);
      check(frames_after == 0 || frames_after == 1, $sformatf(
            "slip %0d: first good codeword %0d frames after the slipped one", slip, frames_after));
      $display("MEASURED M = %0d slip %s%0d beats at codeword beat %0d: first good codeword %0d frame(s) after the slipped one, its last beat %0.2f frame periods after the slip",
               ppm_order(mode), (slip > 0) ? "+" : "", slip, positions[c], frames_after,
               real'((frames_after == 0) ? period - slip_at[c] :
                     2 * period + slip - slip_at[c] + (frames_after - 1) * period) / period);
    end
    sync_lock_summary($sformatf("after a slip at M = %0d", ppm_order(mode)), period, worst_clean,
                      worst_marker);
    free_frames(sent);
    foreach (expected[i]) if (kinds[i] == SYNC_RECORD_SEEN) apz_m_free(expected[i].h);
  endtask

  task automatic test_slip_m16();
    int slips[$];
    int positions[$];
    slips = '{-3, -1, 1, 3};
    positions = '{200, 1890, 1891, 3700};
    sync_slip(MODE_M16, slips, positions);
  endtask

  task automatic test_slip_m128_early();
    int slips[$];
    int positions[$];
    slips = '{-3, -1};
    positions = '{1000, 8640};
    sync_slip(MODE_M128, slips, positions);
  endtask

  task automatic test_slip_m128_late();
    int slips[$];
    int positions[$];
    slips = '{1, 3};
    positions = '{8641, 16800};
    sync_slip(MODE_M128, slips, positions);
  endtask

  // STATUS.SYNC is read until SEARCH for at most 32 cycles after a CTRL.LOOPBACK write, because
  // the specification gives the restart no latency
  task automatic sync_expect_search(input string what);
    localparam int unsigned SWITCH_CYCLES = 32;
    logic [31:0]     data;
    longint unsigned start;
    start = cycle;
    do reg_read(REG_STATUS, data); while (data[1:0] != 2'(SYNC_STATE_SEARCH) &&
                                           cycle - start < SWITCH_CYCLES);
    check(data[1:0] == 2'(SYNC_STATE_SEARCH), $sformatf(
          "%s: STATUS.SYNC reads 0x%0h, not SEARCH, %0d cycles after the write", what, data[1:0],
          cycle - start));
    $display("%s: STATUS.SYNC SEARCH %0d cycles after the write", what, cycle - start);
  endtask

  // the current input item once its codeword is well under way
  task automatic sync_wait_mid_codeword(input int marker, input int codeword, output int item);
    longint unsigned start;
    start = cycle;
    forever begin
      @(posedge clk);
      item = feed_item_start.size() - 1;
      if (item >= 0 && slot_beats >= feed_item_start[item] + marker + codeword / 8 &&
          slot_beats < feed_item_start[item] + marker + codeword / 2)
        break;
      if (cycle - start > 4 * (marker + codeword)) begin
        fail("testbench: no input item in mid-codeword");
        break;
      end
    end
  endtask

  // CTRL.LOOPBACK switched both ways: sync restarts in SEARCH on the new input
  task automatic test_loopback_switch();
    localparam int unsigned EXTERNAL = 16;
    localparam int unsigned ENCODED = 3;
    top_frame        external[$];
    top_frame        encoded [$];
    top_frame        sent    [$];
    top_frame        expected[$];
    int              kinds   [$];
    top_record       list    [$];
    job_t            job;
    int              period;
    int              marker;
    int              codeword;
    int              back;
    int unsigned     count;
    int unsigned     good;
    longint unsigned start;
    period = frame_beats(MODE_M16);
    marker = marker_beats(MODE_M16);
    codeword = codeword_beats(MODE_M16);
    u_watchdog.set_limit(64'(EXTERNAL + 8) * 64'(period) + 200_000);
    job = make_job(8'hA1, 4, 1, 16, 40, 0);
    for (int i = 0; i < EXTERNAL; i++) begin
      external.push_back(new_frame(seed * 100 + i, 0, 0));
      sent.push_back(external[i]);
    end
    for (int i = 0; i < ENCODED; i++) begin
      encoded.push_back(new_frame(seed * 100 + EXTERNAL + i, 0, 0));
      sent.push_back(encoded[i]);
    end

    axi_random(100, 0, 0);
    u_slot_source.gap_percent = 0;
    setup_ring(16);
    set_sync(MODE_M16);
    set_encoder(MODE_M16, RATE_12);
    push_job(job);
    reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_LOCK));
    set_ctrl(1'b1, 1'b0);
    fork
      ring_consumer();
    join_none
    start_consumer();
    foreach (external[i]) feed_frame(external[i].h);
    feed_on = 1'b1;
    sync_watch_ready = 1'b1;

    // external input to LOCK, then loopback while codeword 2 fills
    expect_lock(4 * period, "external input");
    sync_wait_item_beat(2, marker + codeword / 3, 4 * period, "external input");
    check_eq(feed_item_start.size(), 3, "testbench: the switch falls in codeword 2");
    reg_write(REG_IRQ_STATUS, 32'h1FFF);
    set_ctrl(1'b1, 1'b1);
    sync_expect_search("switch to loopback");
    for (int i = 0; i < 3; i++) begin
      expected.push_back(external[i]);
      kinds.push_back((i == 2) ? SYNC_RECORD_LOST : SYNC_RECORD_SENT);
    end

    // the encoder's frames lock and decode
    foreach (encoded[i]) begin
      send_user_frame(encoded[i]);
      expected.push_back(encoded[i]);
      kinds.push_back(SYNC_RECORD_SENT);
    end
    expect_lock(6 * period, "loopback");
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 2, "CNT_LOCK after the lock in loopback");
    reg_wait(REG_CNT_ENC_FRAMES, 32'hFFFF_FFFF, ENCODED, 6 * period, "encoder frames sent");
    check_eq(u_data_source.pending(), 0, "user beats left in the source");
    wait_records(ENCODED + 3, 100_000, "loopback");

    // back to the external input in mid-codeword: SEARCH, then VERIFY at the next marker
    reg_write(REG_IRQ_STATUS, 32'h1FFF);
    sync_wait_mid_codeword(marker, codeword, back);
    set_ctrl(1'b1, 1'b0);
    sync_expect_search("switch back");
    check(back + 3 < EXTERNAL, "testbench: too few external frames after the switch back");
    sync_wait_item_beat(back + 1, marker + LOCK_LATENCY + 20, 2 * period, "switch back");
    reg_check(REG_STATUS, 32'h3, SYNC_STATE_VERIFY, "STATUS.SYNC at the first marker after the switch back");

    // to loopback and back while the provisional codeword fills: it leaves no record
    sync_wait_item_beat(back + 1, marker + codeword / 4, period, "provisional codeword");
    set_ctrl(1'b1, 1'b1);
    sync_expect_search("switch with a provisional codeword");
    wait_cycles(300);
    check_eq(feed_item_start.size(), back + 2, "testbench: second switch back in the same codeword");
    set_ctrl(1'b1, 1'b0);
    sync_expect_search("second switch back");
    for (int i = back + 2; i < EXTERNAL; i++) begin
      expected.push_back(external[i]);
      kinds.push_back(SYNC_RECORD_SENT);
    end
    start = slot_beats;
    expect_lock(4 * period, "after the switch back");
    $display("lock %0d beats after the switch back, at the second marker after it", irq_rise_beats -
             start);
    check(irq_rise_beats >= feed_item_start[back+3] + marker &&
          irq_rise_beats <= feed_item_start[back+3] + marker + LOCK_LATENCY, $sformatf(
          "lock after the switch back at beat %0d, expected at the end of the marker at beat %0d",
          irq_rise_beats, feed_item_start[back+3] + marker));

    feed_wait_empty(EXTERNAL * period);
    drain_records(300_000, count);
    consumer_stop();
    sync_watch_ready = 1'b0;
    check_sequence(0, 0, count, list);
    sync_check_records(list, kinds, expected, sent, job, "loopback switch");
    good = 0;
    foreach (list[i]) if (list[i].flag(F_GOOD)) good++;
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 3, "CNT_LOCK at the end");
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 0, "CNT_LOCK_LOSS, the switches not counted");
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_LOSS), 0, "IRQ_STATUS.LOSS after the switches");
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, "CNT_DROP_CW");
    reg_check(REG_CNT_DROP_BEAT, 32'hFFFF_FFFF, 0, "CNT_DROP_BEAT, beats ignored in loopback");
    reg_check(REG_CNT_ENC_FRAMES, 32'hFFFF_FFFF, ENCODED, "CNT_ENC_FRAMES");
    reg_check(REG_CNT_GOOD, 32'hFFFF_FFFF, good, "CNT_GOOD");
    reg_check(REG_CNT_FAILED, 32'hFFFF_FFFF, count - good, "CNT_FAILED");
    check_eq(count - good, 1, "failed records: the codeword filling at the first switch");
    check_eq(tx_beats_seen, 0, "tx beats offered");
    free_frames(sent);
  endtask

  // clean input after a loss of lock, started at several offsets into a frame
  task automatic sync_lock_time(input int mode, ref int offsets[$]);
    localparam int unsigned LOSS_FAST = 1;
    top_frame        frames  [$];
    top_record       list    [$];
    int              expected_first[$];
    job_t            job;
    int unsigned     count;
    longint unsigned worst_clean;
    longint unsigned worst_marker;
    longint unsigned start;
    int              period;
    int              marker;
    int              silence;
    period = frame_beats(mode);
    marker = marker_beats(mode);
    silence = period / 2;
    u_watchdog.set_limit(64'(offsets.size() * 4 + 3) * 64'(period) + 300_000);

    job = make_job(8'hB1, 2, 1, sync_scale(mode), 40, 0, mode);
    axi_random(100, 0, 0);
    u_slot_source.gap_percent = 0;
    setup_ring(8);
    set_sync(mode);
    push_job(job);
    reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_LOCK));
    reg_write(REG_CTRL, CTRL_ENABLE);
    fork
      ring_consumer();
    join_none
    start_consumer();
    for (int i = 0; i < 2; i++) begin
      frames.push_back(new_frame(seed * 100 + frames.size(), 0, 0, mode));
      feed_frame(frames[$].h);
    end
    feed_on = 1'b1;
    worst_clean = 0;
    worst_marker = 0;
    foreach (offsets[o]) begin
      int              item;
      int              silent_item;
      longint unsigned clean_start;
      int unsigned     rises;

      // one missed marker drops lock in the silence, so that the test stays short
      reg_write(REG_SYNC_CFG, 32'(LOSS_FAST << 16));
      silent_item = feed_items_done + feed_q.size();
      feed_silence(silence);
      item = silent_item + 1;
      for (int i = 0; i < 3; i++) begin
        frames.push_back(new_frame(seed * 100 + frames.size(), 0, 0, mode));
        feed_frame(frames[$].h, (i == 0) ? offsets[o] : 0);
      end
      expected_first.push_back(frames.size() - ((offsets[o] == 0) ? 3 : 2));

      sync_wait_item_beat(silent_item, marker + LOCK_LATENCY + 20, 5 * period, "silence");
      reg_check(REG_STATUS, 32'h3, SYNC_STATE_SEARCH, $sformatf(
                "M = %0d offset %0d: STATUS.SYNC in the silence", ppm_order(mode), offsets[o]));
      set_sync(mode);
      reg_write(REG_IRQ_STATUS, 32'h1FFF);
      rises = irq_rises;
      check(feed_item_start.size() <= item, "testbench: clean input began before the setup");
      while (feed_item_start.size() <= item) @(posedge clk);
      clean_start = feed_item_start[item];
      start = cycle;
      while (irq_rises == rises && cycle - start < 4 * period) @(posedge clk);
      check(irq_rises != rises, $sformatf("M = %0d offset %0d: no lock on clean input",
                                          ppm_order(mode), offsets[o]));
      sync_lock_bound($sformatf("M = %0d offset %0d", ppm_order(mode), offsets[o]), period,
                      clean_start, clean_start + ((offsets[o] == 0) ? 0 : period - offsets[o]),
                      worst_clean, worst_marker);
    end
    feed_wait_empty(4 * period);
    drain_records(300_000, count);
    consumer_stop();
    check_sequence(0, 0, count, list);
    check_by_content(list, frames, job, 0);
    foreach (expected_first[o]) begin
      bit found;
      found = 1'b0;
      foreach (list[i]) begin
        if (list[i].flag(F_HAS_DATA) &&
            bytes_differing(list[i].data, frames[expected_first[o]].user) == 0) begin
          found = 1'b1;
          check_decoded(list[i], frames[expected_first[o]], job, list[i].seq(), $sformatf(
                        "M = %0d offset %0d: first complete clean codeword", ppm_order(mode),
                        offsets[o]));
          check(list[i].flag(F_GOOD), $sformatf("M = %0d offset %0d: first complete codeword not good",
                                                ppm_order(mode), offsets[o]));
        end
      end
      check(found, $sformatf("M = %0d offset %0d: first complete clean codeword not decoded",
                             ppm_order(mode), offsets[o]));
    end
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, offsets.size() + 1, "CNT_LOCK");
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, offsets.size(), "CNT_LOCK_LOSS");
    sync_lock_summary($sformatf("at M = %0d", ppm_order(mode)), period, worst_clean, worst_marker);
    free_frames(frames);
  endtask

  task automatic test_lock_time_m32();
    int offsets[$];
    offsets = '{0, 1, 63, 3057};
    sync_lock_time(MODE_M32, offsets);
  endtask

  task automatic test_lock_time_m64();
    int offsets[$];
    offsets = '{0, 1, 127, 5105};
    sync_lock_time(MODE_M64, offsets);
  endtask

  task automatic test_lock_time_m128();
    int offsets[$];
    offsets = '{1, 255, 8769};
    sync_lock_time(MODE_M128, offsets);
  endtask

  // erasure bursts over markers at M = 128: one miss and back, then LOSS_COUNT misses and back
  task automatic test_sync_loss();
    localparam int MODE = MODE_M128;
    localparam int FRAMES = 9;
    localparam int BURST_FIRST = 8;
    localparam int BURST_AFTER_MARKER = 40;
    int              erased   [FRAMES] = '{0, 0, 1, 0, 1, 1, 1, 0, 0};
    int              state    [FRAMES] = '{1, 2, 3, 2, 3, 3, 0, 1, 2};
    top_frame        frames   [$];
    top_frame        expected [$];
    int              kinds    [$];
    top_record       list     [$];
    job_t            job;
    int              period;
    int              marker;
    int unsigned     count;
    longint unsigned burst_end;
    longint unsigned worst_clean;
    longint unsigned worst_marker;
    period = frame_beats(MODE);
    marker = marker_beats(MODE);
    u_watchdog.set_limit(64'(FRAMES + 3) * 64'(period) + 300_000);
    job = make_job(8'hC1, 3, 1, sync_scale(MODE), 40, 0, MODE);

    for (int i = 0; i < FRAMES; i++) begin
      frames.push_back(new_frame(seed * 100 + i, 0, 0, MODE));
      if (erased[i] != 0) erase_beats(frames[i].h, BURST_FIRST, marker + BURST_AFTER_MARKER);
      check(erased[i] == 0 || marker_hits(frames[i]) < lock_threshold(MODE), $sformatf(
            "input: frame %0d marker still hit under the burst", i));
      // the third consecutive miss returns to SEARCH, so that frame is not accepted
      if (i != 6) begin
        expected.push_back(frames[i]);
        kinds.push_back(SYNC_RECORD_SENT);
      end
      feed_frame(frames[i].h);
    end

    axi_random(100, 0, 0);
    u_slot_source.gap_percent = 0;
    setup_ring(16);
    set_sync(MODE);
    push_job(job);
    reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_LOCK));
    reg_write(REG_CTRL, CTRL_ENABLE);
    fork
      ring_consumer();
    join_none
    start_consumer();
    sync_poll_start();
    feed_on = 1'b1;

    // the state after every marker, with the loss counted only at the third miss in a row
    for (int i = 0; i < FRAMES; i++) begin
      string what;
      what = $sformatf("frame %0d", i);
      sync_wait_item_beat(i, marker + LOCK_LATENCY + 64, 3 * period, what);
      reg_check(REG_STATUS, 32'h3, state[i], $sformatf("%s: STATUS.SYNC %s expected", what,
                                                       sync_state_name(state[i])));
      reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, (i >= 6) ? 1 : 0, $sformatf("%s: CNT_LOCK_LOSS",
                                                                             what));
      reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_LOSS), (i >= 6) ? 32'(1 << IRQ_LOSS) : 0, $sformatf(
                "%s: IRQ_STATUS.LOSS", what));
      reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, (i >= 8) ? 2 : ((i >= 1) ? 1 : 0), $sformatf(
                "%s: CNT_LOCK", what));
      if (i == 1) reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_LOCK));
    end
    sync_poll_stop();
    check(sync_state_trace() == "SEARCH VERIFY LOCK FLYWHEEL LOCK FLYWHEEL SEARCH VERIFY LOCK",
          $sformatf("STATUS.SYNC went %s", sync_state_trace()));

    // regained from the end of the last burst, the marker of frame 7 the first whole one
    check(irq_rises == 2, $sformatf("%0d lock interrupts, expected 2", irq_rises));
    burst_end = feed_item_start[6] + marker + BURST_AFTER_MARKER + 1;
    worst_clean = 0;
    worst_marker = 0;
    sync_lock_bound("M = 128 after the last burst", period, burst_end, feed_item_start[7],
                    worst_clean, worst_marker);
    sync_lock_summary($sformatf("at M = 128 after %0d missed markers", LOSS_COUNT), period,
                      worst_clean, worst_marker);

    feed_wait_empty(2 * period);
    drain_records(300_000, count);
    consumer_stop();
    check_sequence(0, 0, count, list);
    sync_check_records(list, kinds, expected, frames, job, "erasure bursts");
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, "CNT_DROP_CW");
    reg_check(REG_STATUS, 32'h3, SYNC_STATE_LOCK, "STATUS.SYNC at the end");
    free_frames(frames);
  endtask

  // cycles without a beat inside the input of the re-acquisition test
  int relock_gaps = 0;

  // A late slip of 2 to 30 beats while the first two codewords decode at a limit of 16 without
  // early stopping. The codeword that FLYWHEEL starts at the old position ends with SYNC_LOST at
  // the hit and frees its buffer, so the provisional codeword behind the hit is stored, committed
  // at the next marker and decoded, and the codewords of the two frames after it find every
  // buffer held and are dropped.
  task automatic test_relock_busy();
    localparam int FRAMES = 5;
    localparam int LIMIT = 16;
    top_frame        frames  [$];
    top_frame        expected[$];
    int              kinds   [$];
    top_record       list    [$];
    sync_beat_t      stream  [$];
    int              start   [FRAMES];
    int              item    [FRAMES];
    job_t            job;
    int              rate;
    int              slip;
    int              period;
    int              marker;
    int              codeword;
    int              total;
    int              good;
    int unsigned     count;
    logic     [31:0] data;
    string           what;
    string           trace;
    rate = RATE_12;
    slip = 2;
    void'($value$plusargs("rate=%d", rate));
    void'($value$plusargs("slip=%d", slip));
    what = $sformatf("%s, slip +%0d", mode_name(MODE_M16, rate), slip);
    check(slip >= 2 && slip <= 30, $sformatf("testbench: slip of %0d beats outside 2 to 30", slip));
    period = frame_beats(MODE_M16);
    marker = marker_beats(MODE_M16);
    codeword = codeword_beats(MODE_M16);
    u_watchdog.set_limit(300_000);
    job = make_job(8'hE7, LIMIT, 0, sync_scale(MODE_M16), 40, 0, MODE_M16, rate);

    // frames 0 and 1, the slip as silent beats, then frames 2, 3 and 4
    for (int f = 0; f < FRAMES; f++) begin
      sync_beat_t beat;
      frames.push_back(new_frame(seed * 100 + f, 0, 0, MODE_M16, rate));
      frames[f].decode(job);
      check(frames[f].crc, $sformatf("input: clean frame %0d fails its CRC in the model", f));
      if (f == 2) begin
        beat.h = -1;
        beat.beat = 0;
        for (int b = 0; b < slip; b++) stream.push_back(beat);
      end
      start[f] = stream.size();
      item[f] = f + ((f >= 2) ? 1 : 0);
      for (int b = 0; b < period; b++) begin
        beat.h = frames[f].h;
        beat.beat = b;
        stream.push_back(beat);
      end
    end
    total = stream.size();

    // the expected marker misses, and no position but the five markers hits at ACQ_THR
    check(sync_hits(stream, 2 * period, MODE_M16) < lock_threshold(MODE_M16), $sformatf(
          "input: the expected position still hits (%0d)", sync_hits(stream, 2 * period, MODE_M16)));
    for (int s = 0; s + marker <= total; s++) begin
      bit at_marker;
      at_marker = 1'b0;
      foreach (start[f]) if (s == start[f]) at_marker = 1'b1;
      if (at_marker)
        check(sync_hits(stream, s, MODE_M16) >= acq_threshold(MODE_M16), $sformatf(
              "input: marker at beat %0d below the acquisition threshold", s));
      else if (sync_hits(stream, s, MODE_M16) >= acq_threshold(MODE_M16))
        fail($sformatf("input: an acquisition hit at beat %0d outside the markers", s));
    end

    // records: codewords 0 and 1, the codeword started in FLYWHEEL, then frame 2's codeword
    for (int f = 0; f < 2; f++) begin
      expected.push_back(frames[f]);
      kinds.push_back(SYNC_RECORD_SENT);
    end
    expected.push_back(null);
    kinds.push_back(SYNC_RECORD_LOST);
    expected.push_back(frames[2]);
    kinds.push_back(SYNC_RECORD_SENT);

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
    join_none
    start_consumer();
    foreach (frames[f]) begin
      if (f == 2) feed_silence(slip);
      feed_frame(frames[f].h);
    end
    sync_poll_start();
    feed_on = 1'b1;

    // one beat in every cycle from the first to the last
    while (slot_beats == 0) @(posedge clk);
    relock_gaps = 0;
    fork
      begin
        longint unsigned last;
        last = slot_beats;
        while (slot_beats < total) begin
          @(posedge clk);
          if (slot_beats == last) relock_gaps++;
          last = slot_beats;
        end
      end
    join_none

    // LOCK at the marker of frame 1
    sync_wait_item_beat(item[1], marker + LOCK_LATENCY + 20, 2 * period, what);
    reg_check(REG_STATUS, 32'h3, SYNC_STATE_LOCK, $sformatf("%s: STATUS.SYNC after frame 1's marker",
                                                          what));
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 1, $sformatf("%s: CNT_LOCK after frame 1's marker", what));

    // frame 2's codeword stored and waiting for VERIFY when the marker of frame 3 arrives, so
    // nothing dropped and three sequence numbers taken
    sync_wait_item_beat(item[3], 2, 2 * period, what);
    reg_check(REG_NEXT_SEQ, 32'hFFFF, 3, $sformatf(
              "%s: NEXT_SEQ ahead of frame 3's marker (codewords 0 and 1 and the one ended by the slip)",
              what));
    reg_check(REG_STATUS, 32'h3, SYNC_STATE_VERIFY, $sformatf(
              "%s: STATUS.SYNC ahead of frame 3's marker", what));
    check(slot_beats < feed_item_start[item[3]] + marker, $sformatf(
          "testbench, %s: NEXT_SEQ and STATUS read after the end of frame 3's marker", what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, $sformatf(
              "%s: CNT_DROP_CW ahead of frame 3's marker (frame 2's provisional codeword dropped)",
              what));
    reg_check(REG_CNT_DROP_BEAT, 32'hFFFF_FFFF, 0, $sformatf(
              "%s: CNT_DROP_BEAT ahead of frame 3's marker", what));
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_DROP), 0, $sformatf(
              "%s: IRQ_STATUS.DROP ahead of frame 3's marker", what));
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 1, $sformatf(
              "%s: CNT_LOCK_LOSS after the re-acquisition", what));

    // LOCK at frame 3's marker, which commits frame 2's codeword as SEQ 3 and finds every
    // buffer held for the codeword of frame 3
    sync_wait_item_beat(item[4], 12, 2 * period, what);
    reg_check(REG_STATUS, 32'h3, SYNC_STATE_LOCK, $sformatf(
              "%s: STATUS.SYNC at the marker of frame 4", what));
    reg_check(REG_NEXT_SEQ, 32'hFFFF, 4, $sformatf("%s: NEXT_SEQ at the marker of frame 4", what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 1, $sformatf(
              "%s: CNT_DROP_CW at the marker of frame 4 (frame 3's codeword)", what));
    reg_check(REG_CNT_DROP_BEAT, 32'hFFFF_FFFF, codeword, $sformatf(
              "%s: CNT_DROP_BEAT at the marker of frame 4", what));
    check(slot_beats <= feed_item_start[item[4]] + marker, $sformatf(
          "testbench, %s: drop counters read after the first beat of frame 4's codeword", what));
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_DROP), 32'(1 << IRQ_DROP), $sformatf(
              "%s: IRQ_STATUS.DROP at the marker of frame 4", what));
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 2, $sformatf("%s: CNT_LOCK at the marker of frame 4",
                                                        what));

    // The first inner pass of codeword 0 starts no earlier than frame 1's marker, and 16 inner
    // passes at 64 / M symbols a cycle outlast the input, so frame 4's codeword is dropped too.
    sync_wait_item_beat(item[4], period - 1, 2 * period, what);
    check_eq(records_valid(), 0, $sformatf(
             "testbench, %s: a record before the last input beat, so a buffer may have come free",
             what));
    feed_wait_empty(2 * period);
    wait_cycles(100);
    sync_poll_stop();
    trace = sync_state_trace();
    $display("%s: STATUS.SYNC %s", what, trace);
    check(trace == "SEARCH VERIFY LOCK FLYWHEEL VERIFY LOCK" ||
          (slip < 16 && trace == "SEARCH VERIFY LOCK VERIFY LOCK"), $sformatf(
          "%s: STATUS.SYNC went %s", what, trace));
    check_eq(relock_gaps, 0, $sformatf("testbench, %s: cycles without a beat inside the input",
                                       what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 2, $sformatf(
              "%s: CNT_DROP_CW after the input (frames 3 and 4)", what));
    reg_check(REG_CNT_DROP_BEAT, 32'hFFFF_FFFF, 2 * codeword, $sformatf(
              "%s: CNT_DROP_BEAT after the input", what));

    // one record for each accepted codeword, in order
    drain_records(300_000, count);
    consumer_stop();
    check_sequence(0, 0, 4, list);
    sync_check_records(list, kinds, expected, frames, job, what);
    if (list.size() == 4) begin
      check_eq(match_frame(list[3], frames, 0), 2, $sformatf(
               "%s: frame of the bytes of SEQ 3 (frame 2 expected)", what));
      check_eq(list[2].flags(), 32'(1 << SYNC_FLAG_LOST), $sformatf(
               "%s: FLAGS of SEQ 2, ended by the slip", what));
    end
    reg_check(REG_NEXT_SEQ, 32'hFFFF, 4, $sformatf("%s: NEXT_SEQ at the end", what));
    reg_check(REG_CNT_RECORDS, 32'hFFFF_FFFF, 4, $sformatf("%s: CNT_RECORDS", what));
    good = 0;
    for (int f = 0; f < 3; f++) if (frames[f].crc && frames[f].ovf == 0) good++;
    reg_check(REG_CNT_GOOD, 32'hFFFF_FFFF, good, $sformatf("%s: CNT_GOOD", what));
    reg_check(REG_CNT_FAILED, 32'hFFFF_FFFF, 4 - good, $sformatf("%s: CNT_FAILED", what));
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 2, $sformatf("%s: CNT_LOCK at the end", what));
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 1, $sformatf("%s: CNT_LOCK_LOSS at the end", what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 2, $sformatf("%s: CNT_DROP_CW at the end", what));
    reg_check(REG_IRQ_STATUS, 32'((1 << IRQ_LOCK) | (1 << IRQ_LOSS) | (1 << IRQ_DROP)),
              32'((1 << IRQ_LOCK) | (1 << IRQ_LOSS) | (1 << IRQ_DROP)), $sformatf(
              "%s: IRQ_STATUS at the end", what));
    reg_check(REG_STATUS, 32'h3, SYNC_STATE_LOCK, $sformatf("%s: STATUS.SYNC at the end", what));
    free_frames(frames);
  endtask

  // The same slip with the decoder backed up by a full ring of two entries, so that the two
  // codewords ahead of the one that FLYWHEEL starts wait in the channel store without a slot.
  // Frames come one at a time, each followed by a pause longer than any decode, until one is
  // dropped, which leaves three accepted codewords that the decoder cannot take. One more record
  // then lets it take exactly one, and the slip follows. Four accepted codewords are then without
  // a record in the channel store or on their way to it.
  task automatic test_relock_ring_full();
    localparam int LIMIT = 2;
    localparam int PAUSE = 20_000;
    localparam int MAX_PROBE = 16;
    top_frame        frames  [$];
    top_frame        expected[$];
    int              kinds   [$];
    top_record       list    [$];
    sync_beat_t      stream  [$];
    job_t            job;
    int              slip;
    int              period;
    int              marker;
    int              codeword;
    int              dropped;
    int              first_item;
    int unsigned     count;
    int unsigned     written;
    logic     [31:0] data;
    string           what;
    slip = 2;
    void'($value$plusargs("slip=%d", slip));
    what = $sformatf("full ring, slip +%0d", slip);
    check(slip >= 2 && slip <= 30, $sformatf("testbench: slip of %0d beats outside 2 to 30", slip));
    period = frame_beats(MODE_M16);
    marker = marker_beats(MODE_M16);
    codeword = codeword_beats(MODE_M16);
    u_watchdog.set_limit(64'(MAX_PROBE + 8) * 64'(period + PAUSE) + 300_000);
    job = make_job(8'hE9, LIMIT, 1, sync_scale(MODE_M16), 40, 0, MODE_M16, RATE_12);

    axi_random(100, 0, 0);
    u_slot_source.gap_percent = 0;
    setup_ring(2);
    push_job(job);
    reg_write(REG_CTRL, CTRL_ENABLE);
    fork
      ring_consumer();
    join_none
    feed_on = 1'b1;

    // frames until the first drop, with the ring left unread
    dropped = -1;
    for (int f = 0; f < MAX_PROBE && dropped < 0; f++) begin
      frames.push_back(new_frame(seed * 100 + 50 + f, 0, 0, MODE_M16, RATE_12));
      frames[f].decode(job);
      check(frames[f].crc, $sformatf("input: clean frame %0d fails its CRC in the model", f));
      feed_frame(frames[f].h);
      feed_wait_empty(2 * period);
      wait_cycles(PAUSE);
      reg_read(REG_CNT_DROP_CW, data);
      if (data != 0) dropped = f;
    end
    check(dropped >= 3, $sformatf(
          "testbench, %s: no drop, or the first at frame %0d before three codewords were held",
          what, dropped));
    if (dropped < 3) return;
    $display("%s: frame %0d dropped with the ring full, %0d records written", what, dropped,
             records_valid());
    reg_check(REG_NEXT_SEQ, 32'hFFFF, dropped, $sformatf("%s: NEXT_SEQ after the first drop",
                                                         what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 1, $sformatf("%s: CNT_DROP_CW after the first drop",
                                                           what));
    reg_check(REG_STATUS, 32'h3, SYNC_STATE_LOCK, $sformatf("%s: STATUS.SYNC after the first drop",
                                                            what));
    check_eq(records_valid(), 1, $sformatf("%s: records written into a ring of two entries", what));

    // one entry read, so one more record and one more codeword taken
    written = records_valid();
    ring_rd = (ring_rd + 1) % ring_entries;
    reg_write(REG_RING_RD_IDX, ring_rd);
    wait_cycles(PAUSE);
    check_eq(records_valid(), written + 1, $sformatf("%s: records after one entry read", what));

    // the slip as silent beats after the dropped frame, then three frames back to back
    first_item = feed_items_done;
    feed_silence(slip);
    for (int f = dropped + 1; f <= dropped + 3; f++) begin
      frames.push_back(new_frame(seed * 100 + 50 + f, 0, 0, MODE_M16, RATE_12));
      frames[f].decode(job);
      check(frames[f].crc, $sformatf("input: clean frame %0d fails its CRC in the model", f));
      feed_frame(frames[f].h);
    end

    // the dropped frame ahead, as the correlator saw it, then the slip and the three frames
    for (int f = dropped; f <= dropped + 3; f++) begin
      sync_beat_t beat;
      if (f == dropped + 1) begin
        beat.h = -1;
        beat.beat = 0;
        for (int b = 0; b < slip; b++) stream.push_back(beat);
      end
      for (int b = 0; b < period; b++) begin
        beat.h = frames[f].h;
        beat.beat = b;
        stream.push_back(beat);
      end
    end
    check(sync_hits(stream, period, MODE_M16) < lock_threshold(MODE_M16), $sformatf(
          "input: the expected position still hits (%0d)", sync_hits(stream, period, MODE_M16)));
    for (int s = 0; s + marker <= stream.size(); s++) begin
      bit at_marker;
      at_marker = (s == 0) || (s >= period && (s - period - slip) % period == 0);
      if (at_marker)
        check(sync_hits(stream, s, MODE_M16) >= acq_threshold(MODE_M16), $sformatf(
              "input: marker at beat %0d below the acquisition threshold", s));
      else if (sync_hits(stream, s, MODE_M16) >= acq_threshold(MODE_M16))
        fail($sformatf("input: an acquisition hit at beat %0d outside the markers", s));
    end

    // frame dropped + 1 provisional ahead of the next marker, the codeword ended by the slip
    // accepted and nothing more dropped
    sync_wait_item_beat(first_item + 2, 2, 3 * period, what);
    reg_check(REG_NEXT_SEQ, 32'hFFFF, dropped + 1, $sformatf(
              "%s: NEXT_SEQ ahead of the marker after the slip (the codeword ended by it)", what));
    reg_check(REG_STATUS, 32'h3, SYNC_STATE_VERIFY, $sformatf(
              "%s: STATUS.SYNC ahead of the marker after the slip", what));
    check(slot_beats < feed_item_start[first_item+2] + marker, $sformatf(
          "testbench, %s: NEXT_SEQ and STATUS read after the end of the marker", what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 1, $sformatf(
              "%s: CNT_DROP_CW ahead of the marker after the slip (the provisional codeword dropped)",
              what));
    reg_check(REG_CNT_DROP_BEAT, 32'hFFFF_FFFF, codeword, $sformatf(
              "%s: CNT_DROP_BEAT ahead of the marker after the slip", what));

    // committed there, and the two codewords behind it dropped with every buffer held
    sync_wait_item_beat(first_item + 3, 12, 2 * period, what);
    reg_check(REG_STATUS, 32'h3, SYNC_STATE_LOCK, $sformatf("%s: STATUS.SYNC a marker later",
                                                          what));
    reg_check(REG_NEXT_SEQ, 32'hFFFF, dropped + 2, $sformatf("%s: NEXT_SEQ a marker later", what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 2, $sformatf("%s: CNT_DROP_CW a marker later", what));
    feed_wait_empty(2 * period);
    wait_cycles(PAUSE);
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 3, $sformatf("%s: CNT_DROP_CW after the input", what));
    reg_check(REG_CNT_DROP_BEAT, 32'hFFFF_FFFF, 3 * codeword, $sformatf(
              "%s: CNT_DROP_BEAT after the input", what));
    reg_check(REG_NEXT_SEQ, 32'hFFFF, dropped + 2, $sformatf("%s: NEXT_SEQ after the input", what));
    check_eq(records_valid(), written + 1, $sformatf("%s: records written while the ring stayed full",
                                                     what));

    // the ring read from here on: every accepted codeword reported once, in order
    for (int f = 0; f < dropped; f++) begin
      expected.push_back(frames[f]);
      kinds.push_back(SYNC_RECORD_SENT);
    end
    expected.push_back(null);
    kinds.push_back(SYNC_RECORD_LOST);
    expected.push_back(frames[dropped+1]);
    kinds.push_back(SYNC_RECORD_SENT);
    start_consumer();
    drain_records(400_000, count);
    consumer_stop();
    check_sequence(0, 0, dropped + 2, list);
    sync_check_records(list, kinds, expected, frames, job, what);
    if (list.size() == dropped + 2)
      check_eq(match_frame(list[dropped+1], frames, 0), dropped + 1, $sformatf(
               "%s: frame of the bytes of the last record (frame %0d expected)", what, dropped + 1));
    reg_check(REG_CNT_RECORDS, 32'hFFFF_FFFF, dropped + 2, $sformatf("%s: CNT_RECORDS", what));
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 2, $sformatf("%s: CNT_LOCK", what));
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 1, $sformatf("%s: CNT_LOCK_LOSS", what));
    reg_check(REG_STATUS, 32'h3, SYNC_STATE_LOCK, $sformatf("%s: STATUS.SYNC at the end", what));
    free_frames(frames);
  endtask

  // the hold of the tests with two or three slips: a pause after each frame longer than any decode
  // at a limit of 2, and the frames sent before the first drop at most
  localparam int RELOCK_PAUSE = 20_000;
  localparam int RELOCK_MAX_PROBE = 16;
  localparam logic [31:0] RELOCK_IRQ = 32'((1 << IRQ_RECORD) | (1 << IRQ_LOCK) | (1 << IRQ_LOSS) |
                                           (1 << IRQ_DROP));

  // Clean M = 16 frames go in one at a time into a ring of two entries that software leaves
  // unread, until one is dropped. The ring then holds one record, the three buffers hold three
  // codewords, and the decoder and the DMA hold the dropped - 4 others. The given number of
  // entries is then read one at a time, and each read must give exactly one more record.
  task automatic relock_hold(input job_t job, input int frame_seed, input int reads,
                             input string what, ref top_frame frames[$], output int dropped);
    logic     [31:0] data;
    int unsigned     written;
    int              period;
    period = frame_beats(MODE_M16);
    axi_random(100, 0, 0);
    u_slot_source.gap_percent = 0;
    setup_ring(2);
    push_job(job);
    reg_write(REG_CTRL, CTRL_ENABLE);
    fork
      ring_consumer();
    join_none
    feed_on = 1'b1;

    // frames until the first drop
    dropped = -1;
    for (int f = 0; f < RELOCK_MAX_PROBE && dropped < 0; f++) begin
      frames.push_back(new_frame(frame_seed + f, 0, 0, MODE_M16, RATE_12));
      frames[f].decode(job);
      check(frames[f].crc, $sformatf("input: clean frame %0d fails its CRC in the model", f));
      feed_frame(frames[f].h);
      feed_wait_empty(2 * period);
      wait_cycles(RELOCK_PAUSE);
      reg_read(REG_CNT_DROP_CW, data);
      if (data != 0) dropped = f;
    end
    check(dropped >= 4, $sformatf(
          "testbench, %s: no drop, or the first at frame %0d before four codewords were held",
          what, dropped));
    if (dropped < 4) return;
    $display("%s: frame %0d dropped first with the ring full", what, dropped);
    check_eq(records_valid(), 1, $sformatf("%s: records written into a ring of two entries", what));

    // entries read one at a time
    for (int r = 0; r < reads; r++) begin
      written = records_valid();
      ring_rd = (ring_rd + 1) % ring_entries;
      reg_write(REG_RING_RD_IDX, ring_rd);
      wait_cycles(RELOCK_PAUSE);
      check_eq(records_valid(), written + 1, $sformatf("%s: records after entry %0d read", what, r));
    end
    reg_check(REG_NEXT_SEQ, 32'hFFFF, dropped, $sformatf("%s: NEXT_SEQ ahead of the slips", what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 1, $sformatf("%s: CNT_DROP_CW ahead of the slips",
                                                           what));
    reg_check(REG_STATUS, 32'h3, SYNC_STATE_LOCK, $sformatf("%s: STATUS.SYNC ahead of the slips",
                                                            what));
  endtask

  // The correlation over the dropped frame and the frames behind it, with gap[i] silent beats
  // ahead of frame dropped + 1 + i. Every expected position that a slip moves stays below
  // LOCK_THR, and only the markers reach ACQ_THR.
  function automatic void relock_check_input(ref top_frame frames[$], input int dropped,
                                             ref int gap[$], input string what);
    sync_beat_t stream[$];
    sync_beat_t beat;
    int         starts[$];
    int         moved [$];
    int         period;
    int         marker;
    period = frame_beats(MODE_M16);
    marker = marker_beats(MODE_M16);
    for (int f = dropped; f < frames.size(); f++) begin
      if (f > dropped && gap[f-dropped-1] != 0) begin
        moved.push_back(stream.size());
        beat.h = -1;
        beat.beat = 0;
        for (int b = 0; b < gap[f-dropped-1]; b++) stream.push_back(beat);
      end
      starts.push_back(stream.size());
      for (int b = 0; b < period; b++) begin
        beat.h = frames[f].h;
        beat.beat = b;
        stream.push_back(beat);
      end
    end

    foreach (moved[i])
      check(sync_hits(stream, moved[i], MODE_M16) < lock_threshold(MODE_M16), $sformatf(
            "input, %s: the expected position at beat %0d still hits (%0d)", what, moved[i],
            sync_hits(stream, moved[i], MODE_M16)));
    for (int s = 0; s + marker <= stream.size(); s++) begin
      bit at_marker;
      at_marker = 1'b0;
      foreach (starts[i]) if (s == starts[i]) at_marker = 1'b1;
      if (at_marker)
        check(sync_hits(stream, s, MODE_M16) >= acq_threshold(MODE_M16), $sformatf(
              "input, %s: marker at beat %0d below the acquisition threshold", what, s));
      else if (sync_hits(stream, s, MODE_M16) >= acq_threshold(MODE_M16))
        fail($sformatf("input, %s: an acquisition hit at beat %0d outside the markers", what, s));
    end
  endfunction

  // Two late slips of 16 beats with the decoder left room for two more decodes by a ring that
  // software does not read. Frames 0 and 1 are decoded, and the codeword that FLYWHEEL starts at
  // the first slip is taken without a decode, so the decoder holds three codewords whose records
  // the DMA has not taken. Frames 2 and 3 then wait for a decision buffer. The codeword of the
  // second slip waits behind them or is taken past them, which no check below tells apart, so at
  // most three codewords wait at the second hit and frame 4's provisional codeword is stored in
  // the buffer that the lost codeword gave back. Frame 5's codeword finds every buffer held.
  task automatic test_relock_two_slips();
    localparam int SLIP = 16;
    localparam int FRAMES = 6;
    top_frame        frames  [$];
    top_frame        expected[$];
    int              kinds   [$];
    int              gap     [$];
    top_record       list    [$];
    int              item    [FRAMES];
    int              seq     [FRAMES];
    job_t            job;
    int              period;
    int              marker;
    int              codeword;
    int              dropped;
    int              first;
    int              base;
    int              good;
    int unsigned     count;
    string           what;
    string           trace;
    what = "two slips, full ring";
    period = frame_beats(MODE_M16);
    marker = marker_beats(MODE_M16);
    codeword = codeword_beats(MODE_M16);
    u_watchdog.set_limit(64'(RELOCK_MAX_PROBE + 16) * 64'(period + RELOCK_PAUSE) + 400_000);
    job = make_job(8'hEB, 2, 1, sync_scale(MODE_M16), 40, 0, MODE_M16, RATE_12);

    // Five entries read. The first three let the decoder take the three codewords that hold the
    // buffers, and the last two leave it room for two decodes beside the record at the DMA. With
    // another number of codewords held at the first drop the lost codewords would be taken
    // differently, so the expectations below are for three.
    relock_hold(job, seed * 100 + 60, 5, what, frames, dropped);
    if (dropped < 4) return;
    check_eq(dropped - 4, 3, $sformatf(
             "testbench, %s: codewords with data at the decoder and the DMA at the first drop",
             what));

    // frames 0 and 1, a slip, frames 2 and 3, a slip, frames 4 and 5, back to back
    first = dropped + 1;
    for (int f = 0; f < FRAMES; f++) begin
      frames.push_back(new_frame(seed * 100 + 60 + first + f, 0, 0, MODE_M16, RATE_12));
      frames[first+f].decode(job);
      check(frames[first+f].crc, $sformatf("input: clean frame %0d fails its CRC in the model",
                                           first + f));
      gap.push_back((f == 2 || f == 4) ? SLIP : 0);
    end
    relock_check_input(frames, dropped, gap, what);
    reg_write(REG_IRQ_STATUS, RELOCK_IRQ);
    reg_check(REG_IRQ_STATUS, RELOCK_IRQ, 0, $sformatf("%s: IRQ_STATUS cleared ahead of the slips",
                                                     what));
    base = feed_items_done;
    for (int f = 0; f < FRAMES; f++) begin
      if (gap[f] != 0) begin
        feed_silence(gap[f]);
        base++;
      end
      item[f] = base + f;
      feed_frame(frames[first+f].h);
    end
    sync_poll_start();

    // frame 2 provisional ahead of frame 3's marker, behind frames 0 and 1 and the codeword
    // ended by the first slip
    sync_wait_item_beat(item[3], 2, 4 * period, what);
    reg_check(REG_NEXT_SEQ, 32'hFFFF, dropped + 3, $sformatf(
              "%s: NEXT_SEQ ahead of frame 3's marker (frames 0 and 1, the first lost codeword)",
              what));
    reg_check(REG_STATUS, 32'h3, SYNC_STATE_VERIFY, $sformatf(
              "%s: STATUS.SYNC ahead of frame 3's marker", what));
    reg_check(REG_IRQ_STATUS, RELOCK_IRQ, 32'(1 << IRQ_LOSS), $sformatf(
              "%s: IRQ_STATUS ahead of frame 3's marker (the loss alone)", what));
    check(slot_beats < feed_item_start[item[3]] + marker, $sformatf(
          "testbench, %s: NEXT_SEQ, STATUS and IRQ_STATUS read after the end of frame 3's marker",
          what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 1, $sformatf(
              "%s: CNT_DROP_CW ahead of frame 3's marker", what));
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 1, $sformatf(
              "%s: CNT_LOCK_LOSS ahead of frame 3's marker", what));

    // frame 2 committed and frame 3 stored, with two codewords waiting and a buffer free
    sync_wait_item_beat(item[4] - 1, 2, 2 * period, what);
    reg_check(REG_NEXT_SEQ, 32'hFFFF, dropped + 5, $sformatf(
              "%s: NEXT_SEQ ahead of the second slip (frames 2 and 3)", what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 1, $sformatf(
              "%s: CNT_DROP_CW ahead of the second slip", what));
    reg_check(REG_STATUS, 32'h3, SYNC_STATE_LOCK, $sformatf(
              "%s: STATUS.SYNC ahead of the second slip", what));
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 2, $sformatf("%s: CNT_LOCK ahead of the second slip",
                                                        what));

    // The codeword that FLYWHEEL starts at the second slip is stored in the free buffer and gives
    // it back at frame 4's hit. At most three codewords then wait, so frame 4's provisional
    // codeword is stored as well.
    sync_wait_item_beat(item[5], 2, 2 * period, what);
    reg_check(REG_NEXT_SEQ, 32'hFFFF, dropped + 6, $sformatf(
              "%s: NEXT_SEQ ahead of frame 5's marker (the second lost codeword)", what));
    reg_check(REG_STATUS, 32'h3, SYNC_STATE_VERIFY, $sformatf(
              "%s: STATUS.SYNC ahead of frame 5's marker", what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 1, $sformatf(
              "%s: CNT_DROP_CW ahead of frame 5's marker (frame 4's provisional codeword stored)",
              what));
    check(slot_beats < feed_item_start[item[5]] + marker, $sformatf(
          "testbench, %s: NEXT_SEQ, STATUS and CNT_DROP_CW read after the end of frame 5's marker",
          what));
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_DROP), 0, $sformatf(
              "%s: IRQ_STATUS.DROP ahead of frame 5's marker", what));
    reg_check(REG_CNT_DROP_BEAT, 32'hFFFF_FFFF, codeword, $sformatf(
              "%s: CNT_DROP_BEAT ahead of frame 5's marker", what));
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 2, $sformatf(
              "%s: CNT_LOCK_LOSS ahead of frame 5's marker", what));

    // frame 4 committed at frame 5's marker, and frame 5's codeword dropped with every buffer held
    sync_wait_item_beat(item[5], marker + 40, 2 * period, what);
    reg_check(REG_STATUS, 32'h3, SYNC_STATE_LOCK, $sformatf(
              "%s: STATUS.SYNC in frame 5's codeword", what));
    reg_check(REG_NEXT_SEQ, 32'hFFFF, dropped + 7, $sformatf(
              "%s: NEXT_SEQ in frame 5's codeword (frame 4 committed)", what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 2, $sformatf(
              "%s: CNT_DROP_CW in frame 5's codeword (frame 5 dropped)", what));
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_DROP), 32'(1 << IRQ_DROP), $sformatf(
              "%s: IRQ_STATUS.DROP in frame 5's codeword", what));
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 3, $sformatf("%s: CNT_LOCK in frame 5's codeword",
                                                        what));

    // nothing more while the ring stays full
    feed_wait_empty(2 * period);
    wait_cycles(RELOCK_PAUSE);
    sync_poll_stop();
    trace = sync_state_trace();
    $display("%s: STATUS.SYNC %s", what, trace);
    check(trace == "LOCK FLYWHEEL VERIFY LOCK FLYWHEEL VERIFY LOCK", $sformatf(
          "%s: STATUS.SYNC went %s", what, trace));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 2, $sformatf(
              "%s: CNT_DROP_CW after the input (frame 5)", what));
    reg_check(REG_CNT_DROP_BEAT, 32'hFFFF_FFFF, 2 * codeword, $sformatf(
              "%s: CNT_DROP_BEAT after the input", what));
    reg_check(REG_NEXT_SEQ, 32'hFFFF, dropped + 7, $sformatf("%s: NEXT_SEQ after the input", what));
    reg_check(REG_STATUS, 32'h3, SYNC_STATE_LOCK, $sformatf("%s: STATUS.SYNC after the input",
                                                            what));
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_RECORD), 0, $sformatf(
              "%s: IRQ_STATUS.RECORD while the ring stayed full", what));
    check_eq(records_valid(), 6, $sformatf("%s: records written while the ring stayed full", what));

    // the ring read from here on: every accepted codeword reported once, in order
    for (int f = 0; f < dropped; f++) begin
      expected.push_back(frames[f]);
      kinds.push_back(SYNC_RECORD_SENT);
    end
    for (int f = 0; f < FRAMES; f++) begin
      if (gap[f] != 0) begin
        expected.push_back(null);
        kinds.push_back(SYNC_RECORD_LOST);
      end
      seq[f] = kinds.size();
      if (f < FRAMES - 1) begin
        expected.push_back(frames[first+f]);
        kinds.push_back(SYNC_RECORD_SENT);
      end
    end
    start_consumer();
    drain_records(400_000, count);
    consumer_stop();
    check_sequence(0, 0, dropped + 7, list);
    sync_check_records(list, kinds, expected, frames, job, what);
    if (list.size() == dropped + 7) begin
      check_eq(list[dropped+2].flags(), 32'(1 << SYNC_FLAG_LOST), $sformatf(
               "%s: FLAGS of the codeword ended by the first slip", what));
      check_eq(list[dropped+5].flags(), 32'(1 << SYNC_FLAG_LOST), $sformatf(
               "%s: FLAGS of the codeword ended by the second slip", what));
      for (int f = 0; f < FRAMES - 1; f++)
        check_eq(match_frame(list[seq[f]], frames, 0), first + f, $sformatf(
                 "%s: frame of the bytes of SEQ %0d (frame %0d expected)", what, seq[f], f));
    end
    good = 0;
    foreach (kinds[i])
      if (kinds[i] == SYNC_RECORD_SENT && expected[i].crc && expected[i].ovf == 0) good++;
    reg_check(REG_CNT_RECORDS, 32'hFFFF_FFFF, dropped + 7, $sformatf("%s: CNT_RECORDS", what));
    reg_check(REG_CNT_GOOD, 32'hFFFF_FFFF, good, $sformatf("%s: CNT_GOOD", what));
    reg_check(REG_CNT_FAILED, 32'hFFFF_FFFF, dropped + 7 - good, $sformatf("%s: CNT_FAILED", what));
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 3, $sformatf("%s: CNT_LOCK", what));
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 2, $sformatf("%s: CNT_LOCK_LOSS", what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 2, $sformatf("%s: CNT_DROP_CW at the end", what));
    reg_check(REG_IRQ_STATUS, RELOCK_IRQ, RELOCK_IRQ, $sformatf("%s: IRQ_STATUS at the end", what));
    reg_check(REG_STATUS, 32'h3, SYNC_STATE_LOCK, $sformatf("%s: STATUS.SYNC at the end", what));
    free_frames(frames);
  endtask

  // Four late slips of 16 beats with the decoder left room for two more decodes by a ring that
  // software does not read. The codewords that FLYWHEEL starts at the first two slips are taken
  // without a decode and frames 0 and 1 are decoded, so the decoder holds four codewords whose
  // records the DMA has not taken. Acceptance is paused around frames 2 and 3, as in the test of
  // lost codewords alone, so that nothing waits ahead of the codeword of the third slip. Frames 4
  // and 5 then wait behind it in two buffers, and the codeword of the fourth slip is the fourth
  // waiting one and gives its buffer back at the hit. Frame 6's provisional codeword and frame 7's
  // codeword each find a buffer free and four codewords waiting, and both are dropped.
  task automatic test_record_limit();
    localparam int SLIP = 16;
    localparam int FRAMES = 8;
    localparam int PAUSED = 2;
    localparam int ENABLE_BEAT = 1000;
    top_frame        frames  [$];
    top_frame        expected[$];
    int              kinds   [$];
    int              gap     [$];
    top_record       list    [$];
    int              item    [FRAMES];
    int              seq     [FRAMES];
    job_t            job;
    int              period;
    int              marker;
    int              codeword;
    int              dropped;
    int              first;
    int              base;
    int              good;
    int unsigned     count;
    string           what;
    string           trace;
    string           expected_trace;
    what = "record limit, full ring";
    period = frame_beats(MODE_M16);
    marker = marker_beats(MODE_M16);
    codeword = codeword_beats(MODE_M16);
    u_watchdog.set_limit(64'(RELOCK_MAX_PROBE + 18) * 64'(period + RELOCK_PAUSE) + 400_000);
    job = make_job(8'hEF, 2, 1, sync_scale(MODE_M16), 40, 0, MODE_M16, RATE_12);

    // Five entries read, which leaves the decoder room for two decodes beside the record at the
    // DMA. With another number of codewords held at the first drop the lost codewords would be
    // taken differently, so the expectations below are for three.
    relock_hold(job, seed * 100 + 70, 5, what, frames, dropped);
    if (dropped < 4) return;
    check_eq(dropped - 4, 3, $sformatf(
             "testbench, %s: codewords with data at the decoder and the DMA at the first drop",
             what));

    // a slip ahead of frames 0, 2, 4 and 6, with frames 0 to 7 back to back
    first = dropped + 1;
    for (int f = 0; f < FRAMES; f++) begin
      frames.push_back(new_frame(seed * 100 + 70 + first + f, 0, 0, MODE_M16, RATE_12));
      frames[first+f].decode(job);
      check(frames[first+f].crc, $sformatf("input: clean frame %0d fails its CRC in the model",
                                           first + f));
      gap.push_back((f % 2 == 0) ? SLIP : 0);
    end
    relock_check_input(frames, dropped, gap, what);
    reg_write(REG_IRQ_STATUS, RELOCK_IRQ);
    reg_check(REG_IRQ_STATUS, RELOCK_IRQ, 0, $sformatf("%s: IRQ_STATUS cleared ahead of the slips",
                                                     what));
    base = feed_items_done;
    for (int f = 0; f < FRAMES; f++) begin
      if (gap[f] != 0) begin
        feed_silence(gap[f]);
        base++;
      end
      item[f] = base + f;
      feed_frame(frames[first+f].h);
    end
    sync_poll_start();

    // the first lost codeword accepted, and frame 0 provisional
    sync_wait_item_beat(item[1], 2, 2 * period, what);
    reg_check(REG_NEXT_SEQ, 32'hFFFF, dropped + 1, $sformatf(
              "%s: NEXT_SEQ ahead of frame 1's marker (the first lost codeword)", what));
    reg_check(REG_STATUS, 32'h3, SYNC_STATE_VERIFY, $sformatf(
              "%s: STATUS.SYNC ahead of frame 1's marker", what));
    reg_check(REG_IRQ_STATUS, RELOCK_IRQ, 32'(1 << IRQ_LOSS), $sformatf(
              "%s: IRQ_STATUS ahead of frame 1's marker (the loss alone)", what));
    check(slot_beats < feed_item_start[item[1]] + marker, $sformatf(
          "testbench, %s: NEXT_SEQ, STATUS and IRQ_STATUS read after the end of frame 1's marker",
          what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 1, $sformatf(
              "%s: CNT_DROP_CW ahead of frame 1's marker", what));
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 1, $sformatf(
              "%s: CNT_LOCK_LOSS ahead of frame 1's marker", what));

    // frames 0 and 1 accepted and taken to decode
    sync_wait_item_beat(item[2] - 1, 2, 2 * period, what);
    reg_check(REG_NEXT_SEQ, 32'hFFFF, dropped + 3, $sformatf(
              "%s: NEXT_SEQ ahead of the second slip (frames 0 and 1)", what));
    reg_check(REG_STATUS, 32'h3, SYNC_STATE_LOCK, $sformatf(
              "%s: STATUS.SYNC ahead of the second slip", what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 1, $sformatf(
              "%s: CNT_DROP_CW ahead of the second slip", what));
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 2, $sformatf("%s: CNT_LOCK ahead of the second slip",
                                                        what));

    // The second lost codeword is accepted, and acceptance stops while frame 2's provisional
    // codeword waits for VERIFY, so that it is discarded.
    sync_wait_item_beat(item[PAUSED], marker + ENABLE_BEAT, 2 * period, what);
    reg_write(REG_CTRL, 0);
    sync_wait_item_beat(item[PAUSED+1], 2, 2 * period, what);
    reg_check(REG_NEXT_SEQ, 32'hFFFF, dropped + 4, $sformatf(
              "%s: NEXT_SEQ ahead of frame 3's marker (the second lost codeword)", what));
    reg_check(REG_STATUS, 32'h3, SYNC_STATE_VERIFY, $sformatf(
              "%s: STATUS.SYNC ahead of frame 3's marker", what));
    check(slot_beats < feed_item_start[item[PAUSED+1]] + marker, $sformatf(
          "testbench, %s: NEXT_SEQ and STATUS read after the end of frame 3's marker", what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 1, $sformatf(
              "%s: CNT_DROP_CW ahead of frame 3's marker", what));
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 2, $sformatf(
              "%s: CNT_LOCK_LOSS ahead of frame 3's marker", what));

    // LOCK at frame 3's marker with nothing to commit, and acceptance set again only while frame
    // 3's codeword fills, so that it is not accepted
    sync_wait_item_beat(item[PAUSED+1], marker + ENABLE_BEAT, 2 * period, what);
    reg_check(REG_STATUS, 32'h3, SYNC_STATE_LOCK, $sformatf(
              "%s: STATUS.SYNC in frame 3's codeword", what));
    reg_check(REG_NEXT_SEQ, 32'hFFFF, dropped + 4, $sformatf(
              "%s: NEXT_SEQ in frame 3's codeword, acceptance stopped", what));
    reg_write(REG_CTRL, CTRL_ENABLE);

    // nothing accepted or dropped from frames 2 and 3
    sync_wait_item_beat(item[4] - 1, 2, 2 * period, what);
    reg_check(REG_NEXT_SEQ, 32'hFFFF, dropped + 4, $sformatf(
              "%s: NEXT_SEQ ahead of the third slip (frames 2 and 3 not accepted)", what));
    reg_check(REG_STATUS, 32'h3, SYNC_STATE_LOCK, $sformatf(
              "%s: STATUS.SYNC ahead of the third slip", what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 1, $sformatf(
              "%s: CNT_DROP_CW ahead of the third slip", what));
    reg_check(REG_CNT_DROP_BEAT, 32'hFFFF_FFFF, codeword, $sformatf(
              "%s: CNT_DROP_BEAT ahead of the third slip", what));
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 3, $sformatf("%s: CNT_LOCK ahead of the third slip",
                                                        what));

    // The third lost codeword waits, because the decoder holds four, and frame 4's provisional
    // codeword is stored.
    sync_wait_item_beat(item[5], 2, 2 * period, what);
    reg_check(REG_NEXT_SEQ, 32'hFFFF, dropped + 5, $sformatf(
              "%s: NEXT_SEQ ahead of frame 5's marker (the third lost codeword)", what));
    reg_check(REG_STATUS, 32'h3, SYNC_STATE_VERIFY, $sformatf(
              "%s: STATUS.SYNC ahead of frame 5's marker", what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 1, $sformatf(
              "%s: CNT_DROP_CW ahead of frame 5's marker (frame 4's provisional codeword stored)",
              what));
    check(slot_beats < feed_item_start[item[5]] + marker, $sformatf(
          "testbench, %s: NEXT_SEQ, STATUS and CNT_DROP_CW read after the end of frame 5's marker",
          what));
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 3, $sformatf(
              "%s: CNT_LOCK_LOSS ahead of frame 5's marker", what));

    // frames 4 and 5 accepted, three codewords waiting in two buffers
    sync_wait_item_beat(item[6] - 1, 2, 2 * period, what);
    reg_check(REG_NEXT_SEQ, 32'hFFFF, dropped + 7, $sformatf(
              "%s: NEXT_SEQ ahead of the fourth slip (frames 4 and 5)", what));
    reg_check(REG_STATUS, 32'h3, SYNC_STATE_LOCK, $sformatf(
              "%s: STATUS.SYNC ahead of the fourth slip", what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 1, $sformatf(
              "%s: CNT_DROP_CW ahead of the fourth slip", what));
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_DROP), 0, $sformatf(
              "%s: IRQ_STATUS.DROP ahead of the fourth slip", what));
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 4, $sformatf("%s: CNT_LOCK ahead of the fourth slip",
                                                        what));

    // The fourth lost codeword is accepted with a buffer free and is the fourth waiting one, so
    // frame 6's provisional codeword is dropped with the buffer that it gave back free.
    sync_wait_item_beat(item[7], 2, 2 * period, what);
    reg_check(REG_NEXT_SEQ, 32'hFFFF, dropped + 8, $sformatf(
              "%s: NEXT_SEQ ahead of frame 7's marker (the fourth lost codeword)", what));
    reg_check(REG_STATUS, 32'h3, SYNC_STATE_VERIFY, $sformatf(
              "%s: STATUS.SYNC ahead of frame 7's marker", what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 2, $sformatf(
              "%s: CNT_DROP_CW ahead of frame 7's marker (frame 6's provisional codeword dropped)",
              what));
    check(slot_beats < feed_item_start[item[7]] + marker, $sformatf(
          "testbench, %s: NEXT_SEQ, STATUS and CNT_DROP_CW read after the end of frame 7's marker",
          what));
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_DROP), 32'(1 << IRQ_DROP), $sformatf(
              "%s: IRQ_STATUS.DROP ahead of frame 7's marker", what));
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 4, $sformatf(
              "%s: CNT_LOCK_LOSS ahead of frame 7's marker", what));
    sync_wait_item_beat(item[7], marker - 8, 2 * period, what);
    reg_check(REG_CNT_DROP_BEAT, 32'hFFFF_FFFF, 2 * codeword, $sformatf(
              "%s: CNT_DROP_BEAT at the end of frame 7's marker", what));
    check(slot_beats < feed_item_start[item[7]] + marker, $sformatf(
          "testbench, %s: CNT_DROP_BEAT read after the end of frame 7's marker", what));

    // LOCK at frame 7's marker with nothing to commit, and frame 7's codeword dropped with the
    // same buffer free
    sync_wait_item_beat(item[7], marker + 40, 2 * period, what);
    reg_check(REG_STATUS, 32'h3, SYNC_STATE_LOCK, $sformatf(
              "%s: STATUS.SYNC in frame 7's codeword", what));
    reg_check(REG_NEXT_SEQ, 32'hFFFF, dropped + 8, $sformatf(
              "%s: NEXT_SEQ in frame 7's codeword", what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 3, $sformatf(
              "%s: CNT_DROP_CW in frame 7's codeword (frame 7 dropped)", what));
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 5, $sformatf("%s: CNT_LOCK in frame 7's codeword",
                                                        what));

    // nothing more while the ring stays full
    feed_wait_empty(2 * period);
    wait_cycles(RELOCK_PAUSE);
    sync_poll_stop();
    trace = sync_state_trace();
    $display("%s: STATUS.SYNC %s", what, trace);
    expected_trace = "LOCK";
    repeat (4) expected_trace = {expected_trace, " FLYWHEEL VERIFY LOCK"};
    check(trace == expected_trace, $sformatf("%s: STATUS.SYNC went %s", what, trace));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 3, $sformatf(
              "%s: CNT_DROP_CW after the input (frames 6 and 7)", what));
    reg_check(REG_CNT_DROP_BEAT, 32'hFFFF_FFFF, 3 * codeword, $sformatf(
              "%s: CNT_DROP_BEAT after the input", what));
    reg_check(REG_NEXT_SEQ, 32'hFFFF, dropped + 8, $sformatf("%s: NEXT_SEQ after the input", what));
    reg_check(REG_STATUS, 32'h3, SYNC_STATE_LOCK, $sformatf("%s: STATUS.SYNC after the input",
                                                            what));
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_RECORD), 0, $sformatf(
              "%s: IRQ_STATUS.RECORD while the ring stayed full", what));
    check_eq(records_valid(), 6, $sformatf("%s: records written while the ring stayed full", what));

    // the ring read from here on: every accepted codeword reported once, in order
    for (int f = 0; f < dropped; f++) begin
      expected.push_back(frames[f]);
      kinds.push_back(SYNC_RECORD_SENT);
    end
    for (int f = 0; f < FRAMES; f++) begin
      if (gap[f] != 0) begin
        expected.push_back(null);
        kinds.push_back(SYNC_RECORD_LOST);
      end
      seq[f] = kinds.size();
      if (f != PAUSED && f != PAUSED + 1 && f < FRAMES - 2) begin
        expected.push_back(frames[first+f]);
        kinds.push_back(SYNC_RECORD_SENT);
      end
    end
    check_eq(kinds.size(), dropped + 8, "testbench: records expected");
    start_consumer();
    drain_records(400_000, count);
    consumer_stop();
    check_sequence(0, 0, dropped + 8, list);
    sync_check_records(list, kinds, expected, frames, job, what);
    if (list.size() == kinds.size()) begin
      for (int f = 0; f < FRAMES; f += 2)
        check_eq(list[seq[f]-1].flags(), 32'(1 << SYNC_FLAG_LOST), $sformatf(
                 "%s: FLAGS of SEQ %0d, ended by the slip ahead of frame %0d", what, seq[f] - 1, f));
      for (int f = 0; f < FRAMES - 2; f++)
        if (f != PAUSED && f != PAUSED + 1)
          check_eq(match_frame(list[seq[f]], frames, 0), first + f, $sformatf(
                   "%s: frame of the bytes of SEQ %0d (frame %0d expected)", what, seq[f], f));
    end
    good = 0;
    foreach (kinds[i])
      if (kinds[i] == SYNC_RECORD_SENT && expected[i].crc && expected[i].ovf == 0) good++;
    reg_check(REG_CNT_RECORDS, 32'hFFFF_FFFF, dropped + 8, $sformatf("%s: CNT_RECORDS", what));
    reg_check(REG_CNT_GOOD, 32'hFFFF_FFFF, good, $sformatf("%s: CNT_GOOD", what));
    reg_check(REG_CNT_FAILED, 32'hFFFF_FFFF, dropped + 8 - good, $sformatf("%s: CNT_FAILED", what));
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 5, $sformatf("%s: CNT_LOCK", what));
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 4, $sformatf("%s: CNT_LOCK_LOSS", what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 3, $sformatf("%s: CNT_DROP_CW at the end", what));
    reg_check(REG_IRQ_STATUS, RELOCK_IRQ, RELOCK_IRQ, $sformatf("%s: IRQ_STATUS at the end", what));
    reg_check(REG_STATUS, 32'h3, SYNC_STATE_LOCK, $sformatf("%s: STATUS.SYNC at the end", what));
    free_frames(frames);
  endtask

  // Sync-lost codewords alone fill the four places of waiting codewords, with every buffer free.
  // The decoder is left room for two more decodes by a ring that software does not read. In each
  // round a late slip of 16 beats ends the codeword that FLYWHEEL starts, acceptance is stopped
  // while the provisional codeword behind the hit waits for VERIFY, so that it is discarded, and
  // set again while the codeword after the next marker fills, so that it is not accepted. The
  // lost codewords of the first two rounds are taken without a decode and frames 4 and 5, which
  // follow without a slip, are decoded, so the decoder holds four codewords whose records the DMA
  // has not taken, five with the one at the DMA. The lost codewords of the next four rounds wait,
  // and in the last round acceptance stays on, so frame 12's provisional codeword and frame 13's
  // codeword each find four waiting and are dropped.
  task automatic test_record_limit_lost();
    localparam int SLIP = 16;
    localparam int FRAMES = 14;
    localparam int PLAIN = 4;
    localparam int ENABLE_BEAT = 1000;
    top_frame        frames  [$];
    top_frame        expected[$];
    int              kinds   [$];
    int              gap     [$];
    top_record       list    [$];
    int              item    [FRAMES];
    int              seq     [FRAMES];
    int              accepted[FRAMES];
    job_t            job;
    int              period;
    int              marker;
    int              codeword;
    int              dropped;
    int              first;
    int              base;
    int              rounds;
    int              good;
    int unsigned     count;
    string           what;
    string           trace;
    string           expected_trace;
    what = "record limit, lost codewords alone";
    period = frame_beats(MODE_M16);
    marker = marker_beats(MODE_M16);
    codeword = codeword_beats(MODE_M16);
    u_watchdog.set_limit(64'(RELOCK_MAX_PROBE + 24) * 64'(period + RELOCK_PAUSE) + 400_000);
    job = make_job(8'hF1, 2, 1, sync_scale(MODE_M16), 40, 0, MODE_M16, RATE_12);

    // Five entries read, which leaves the decoder room for two decodes beside the record at the
    // DMA. The two lost codewords and frames 4 and 5 then fill its four places. With another
    // number of codewords held at the first drop a decoded codeword would be left in the decoder
    // or waiting, so the expectations below are for three.
    relock_hold(job, seed * 100 + 30, 5, what, frames, dropped);
    if (dropped < 4) return;
    check_eq(dropped - 4, 3, $sformatf(
             "testbench, %s: codewords with data at the decoder and the DMA at the first drop",
             what));

    // rounds of a slip and two frames, with frames 4 and 5 plain, and the sequence numbers taken
    // ahead of each frame's marker
    first = dropped + 1;
    for (int f = 0; f < FRAMES; f++) begin
      frames.push_back(new_frame(seed * 100 + 30 + first + f, 0, 0, MODE_M16, RATE_12));
      frames[first+f].decode(job);
      check(frames[first+f].crc, $sformatf("input: clean frame %0d fails its CRC in the model",
                                           first + f));
      gap.push_back((f % 2 == 0 && f != PLAIN) ? SLIP : 0);
    end
    relock_check_input(frames, dropped, gap, what);
    for (int f = 0; f < FRAMES; f++) begin
      accepted[f] = (f == 0) ? 0 : accepted[f-1] + ((f - 1 == PLAIN || f - 1 == PLAIN + 1) ? 1 : 0);
      if (gap[f] != 0) accepted[f]++;
    end
    reg_write(REG_IRQ_STATUS, RELOCK_IRQ);
    reg_check(REG_IRQ_STATUS, RELOCK_IRQ, 0, $sformatf("%s: IRQ_STATUS cleared ahead of the slips",
                                                     what));
    base = feed_items_done;
    for (int f = 0; f < FRAMES; f++) begin
      if (gap[f] != 0) begin
        feed_silence(gap[f]);
        base++;
      end
      item[f] = base + f;
      feed_frame(frames[first+f].h);
    end
    sync_poll_start();

    rounds = 0;
    for (int f = 0; f < FRAMES - 1; f++) begin
      string name;
      name = $sformatf("%s, frame %0d", what, f);

      // ahead of each slip: the rounds before it, and nothing dropped
      if (gap[f] != 0) begin
        sync_wait_item_beat(item[f] - 1, 2, 4 * period, name);
        reg_check(REG_NEXT_SEQ, 32'hFFFF, dropped + accepted[f] - 1, $sformatf(
                  "%s: NEXT_SEQ ahead of the slip", name));
        reg_check(REG_STATUS, 32'h3, SYNC_STATE_LOCK, $sformatf("%s: STATUS.SYNC ahead of the slip",
                                                                name));
        reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 1, $sformatf("%s: CNT_DROP_CW ahead of the slip",
                                                               name));
        reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_DROP), 0, $sformatf(
                  "%s: IRQ_STATUS.DROP ahead of the slip", name));
        reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 1 + rounds, $sformatf(
                  "%s: CNT_LOCK ahead of the slip", name));
        reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, rounds, $sformatf(
                  "%s: CNT_LOCK_LOSS ahead of the slip", name));
        rounds++;
        if (f == FRAMES - 2) continue;

        // the lost codeword has its sequence number and the provisional one has none
        sync_wait_item_beat(item[f+1], 2, 2 * period, name);
        reg_check(REG_NEXT_SEQ, 32'hFFFF, dropped + accepted[f], $sformatf(
                  "%s: NEXT_SEQ ahead of the next marker (the lost codeword)", name));
        reg_check(REG_STATUS, 32'h3, SYNC_STATE_VERIFY, $sformatf(
                  "%s: STATUS.SYNC ahead of the next marker", name));
        check(slot_beats < feed_item_start[item[f+1]] + marker, $sformatf(
              "testbench, %s: NEXT_SEQ and STATUS read after the end of the next marker", name));

        // The provisional codeword is discarded when acceptance stops, and the codeword after the
        // next marker is not accepted, because acceptance is set again only while it fills.
        sync_wait_item_beat(item[f], marker + ENABLE_BEAT, 2 * period, name);
        reg_write(REG_CTRL, 0);
        sync_wait_item_beat(item[f+1], marker + ENABLE_BEAT, 2 * period, name);
        reg_check(REG_STATUS, 32'h3, SYNC_STATE_LOCK, $sformatf(
                  "%s: STATUS.SYNC in the next codeword", name));
        reg_check(REG_NEXT_SEQ, 32'hFFFF, dropped + accepted[f], $sformatf(
                  "%s: NEXT_SEQ in the next codeword, acceptance stopped", name));
        reg_write(REG_CTRL, CTRL_ENABLE);
      end
    end

    // The last round's lost codeword is the fourth waiting, so frame 12's provisional codeword
    // is dropped with every buffer free.
    sync_wait_item_beat(item[FRAMES-1], 2, 2 * period, what);
    reg_check(REG_NEXT_SEQ, 32'hFFFF, dropped + accepted[FRAMES-1], $sformatf(
              "%s: NEXT_SEQ ahead of frame 13's marker", what));
    reg_check(REG_STATUS, 32'h3, SYNC_STATE_VERIFY, $sformatf(
              "%s: STATUS.SYNC ahead of frame 13's marker", what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 2, $sformatf(
              "%s: CNT_DROP_CW ahead of frame 13's marker (frame 12's provisional codeword dropped)",
              what));
    check(slot_beats < feed_item_start[item[FRAMES-1]] + marker, $sformatf(
          "testbench, %s: NEXT_SEQ, STATUS and CNT_DROP_CW read after the end of frame 13's marker",
          what));
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_DROP), 32'(1 << IRQ_DROP), $sformatf(
              "%s: IRQ_STATUS.DROP ahead of frame 13's marker", what));
    sync_wait_item_beat(item[FRAMES-1], marker - 8, 2 * period, what);
    reg_check(REG_CNT_DROP_BEAT, 32'hFFFF_FFFF, 2 * codeword, $sformatf(
              "%s: CNT_DROP_BEAT at the end of frame 13's marker", what));
    check(slot_beats < feed_item_start[item[FRAMES-1]] + marker, $sformatf(
          "testbench, %s: CNT_DROP_BEAT read after the end of frame 13's marker", what));

    // LOCK at frame 13's marker with nothing to commit, and its codeword dropped as well
    sync_wait_item_beat(item[FRAMES-1], marker + 40, 2 * period, what);
    reg_check(REG_STATUS, 32'h3, SYNC_STATE_LOCK, $sformatf(
              "%s: STATUS.SYNC in frame 13's codeword", what));
    reg_check(REG_NEXT_SEQ, 32'hFFFF, dropped + accepted[FRAMES-1], $sformatf(
              "%s: NEXT_SEQ in frame 13's codeword", what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 3, $sformatf(
              "%s: CNT_DROP_CW in frame 13's codeword (frame 13 dropped)", what));

    // nothing more while the ring stays full
    feed_wait_empty(2 * period);
    wait_cycles(RELOCK_PAUSE);
    sync_poll_stop();
    trace = sync_state_trace();
    $display("%s: STATUS.SYNC %s", what, trace);
    expected_trace = "LOCK";
    repeat (rounds) expected_trace = {expected_trace, " FLYWHEEL VERIFY LOCK"};
    check(trace == expected_trace, $sformatf("%s: STATUS.SYNC went %s", what, trace));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 3, $sformatf(
              "%s: CNT_DROP_CW after the input (frames 12 and 13)", what));
    reg_check(REG_CNT_DROP_BEAT, 32'hFFFF_FFFF, 3 * codeword, $sformatf(
              "%s: CNT_DROP_BEAT after the input", what));
    reg_check(REG_NEXT_SEQ, 32'hFFFF, dropped + accepted[FRAMES-1], $sformatf(
              "%s: NEXT_SEQ after the input", what));
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_RECORD), 0, $sformatf(
              "%s: IRQ_STATUS.RECORD while the ring stayed full", what));
    check_eq(records_valid(), 6, $sformatf("%s: records written while the ring stayed full", what));

    // the ring read from here on: the lost codewords and frames 4 and 5, in order
    for (int f = 0; f < dropped; f++) begin
      expected.push_back(frames[f]);
      kinds.push_back(SYNC_RECORD_SENT);
    end
    for (int f = 0; f < FRAMES; f++) begin
      if (gap[f] != 0) begin
        expected.push_back(null);
        kinds.push_back(SYNC_RECORD_LOST);
      end
      seq[f] = kinds.size();
      if (f == PLAIN || f == PLAIN + 1) begin
        expected.push_back(frames[first+f]);
        kinds.push_back(SYNC_RECORD_SENT);
      end
    end
    check_eq(kinds.size(), dropped + accepted[FRAMES-1], "testbench: records expected");
    start_consumer();
    drain_records(400_000, count);
    consumer_stop();
    check_sequence(0, 0, dropped + accepted[FRAMES-1], list);
    sync_check_records(list, kinds, expected, frames, job, what);
    if (list.size() == kinds.size()) begin
      foreach (kinds[i])
        if (kinds[i] == SYNC_RECORD_LOST)
          check_eq(list[i].flags(), 32'(1 << SYNC_FLAG_LOST), $sformatf(
                   "%s: FLAGS of SEQ %0d, ended by a slip", what, i));
      for (int f = PLAIN; f <= PLAIN + 1; f++)
        check_eq(match_frame(list[seq[f]], frames, 0), first + f, $sformatf(
                 "%s: frame of the bytes of SEQ %0d (frame %0d expected)", what, seq[f], f));
    end
    good = 0;
    foreach (kinds[i])
      if (kinds[i] == SYNC_RECORD_SENT && expected[i].crc && expected[i].ovf == 0) good++;
    reg_check(REG_CNT_RECORDS, 32'hFFFF_FFFF, kinds.size(), $sformatf("%s: CNT_RECORDS", what));
    reg_check(REG_CNT_GOOD, 32'hFFFF_FFFF, good, $sformatf("%s: CNT_GOOD", what));
    reg_check(REG_CNT_FAILED, 32'hFFFF_FFFF, kinds.size() - good, $sformatf("%s: CNT_FAILED",
                                                                            what));
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 1 + rounds, $sformatf("%s: CNT_LOCK", what));
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, rounds, $sformatf("%s: CNT_LOCK_LOSS", what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 3, $sformatf("%s: CNT_DROP_CW at the end", what));
    reg_check(REG_IRQ_STATUS, RELOCK_IRQ, RELOCK_IRQ, $sformatf("%s: IRQ_STATUS at the end", what));
    reg_check(REG_STATUS, 32'h3, SYNC_STATE_LOCK, $sformatf("%s: STATUS.SYNC at the end", what));
    free_frames(frames);
  endtask

  // A copy of the marker 5 beats ahead of frame 2's, over the last beats of frame 1's codeword,
  // while frames 0 and 1 decode at a limit of 16 without early stopping. The early hit takes the
  // third buffer for its provisional codeword, and frame 2's own marker then reverts sync to
  // LOCK at the old position. The discarded codeword gives the buffer back at once, so frame 2's
  // codeword is stored there and frames 3 and 4 find every buffer held.
  task automatic test_revert_busy();
    localparam int FRAMES = 5;
    localparam int LIMIT = 16;
    localparam int EARLY = 5;
    top_frame        frames  [$];
    top_frame        expected[$];
    int              kinds   [$];
    top_record       list    [$];
    int              lane_of [$];
    int              item    [FRAMES];
    job_t            job;
    int              period;
    int              marker;
    int              codeword;
    int              base;
    int unsigned     count;
    string           what;
    string           trace;
    what = $sformatf("false hit %0d beats early, two decodes", EARLY);
    period = frame_beats(MODE_M16);
    marker = marker_beats(MODE_M16);
    codeword = codeword_beats(MODE_M16);
    u_watchdog.set_limit(300_000);
    job = make_job(8'hED, LIMIT, 0, sync_scale(MODE_M16), 40, 0, MODE_M16, RATE_12);

    // marker pulse lanes as sent, planted from EARLY beats ahead of frame 2's marker
    for (int f = 0; f < FRAMES; f++) frames.push_back(new_frame(seed * 100 + 80 + f, 0, 0,
                                                                MODE_M16, RATE_12));
    for (int beat = 0; beat < marker; beat++) begin
      lane_of.push_back(-1);
      for (int lane = 0; lane < LANES; lane++)
        if (apz_m_tx_count(frames[2].h, beat, lane, PULSE) != 0) lane_of[beat] = lane;
      check(lane_of[beat] >= 0, $sformatf("testbench: no pulse in marker beat %0d", beat));
    end
    for (int beat = 0; beat < EARLY; beat++)
      apz_m_set_rx(frames[1].h, period - EARLY + beat, lane_of[beat],
                   apz_m_tx_count(frames[2].h, beat, lane_of[beat], PULSE), 0);
    for (int beat = EARLY; beat < marker; beat++)
      apz_m_set_rx(frames[2].h, beat - EARLY, lane_of[beat],
                   apz_m_tx_count(frames[2].h, beat, lane_of[beat], PULSE), 0);
    foreach (frames[f]) begin
      frames[f].decode(job);
      check(frames[f].crc, $sformatf("input: frame %0d fails its CRC in the model", f));
    end

    axi_random(100, 0, 0);
    u_slot_source.gap_percent = 0;
    setup_ring(16);
    push_job(job);
    reg_write(REG_CTRL, CTRL_ENABLE);
    fork
      ring_consumer();
    join_none
    start_consumer();
    base = feed_items_done;
    foreach (frames[f]) begin
      item[f] = base + f;
      feed_frame(frames[f].h);
    end
    sync_poll_start();
    feed_on = 1'b1;

    // frame 2's codeword stored in the buffer of the discarded provisional codeword
    sync_wait_item_beat(item[3], 2, 4 * period, what);
    reg_check(REG_STATUS, 32'h3, SYNC_STATE_LOCK, $sformatf(
              "%s: STATUS.SYNC ahead of frame 3's marker (reverted to the old position)", what));
    reg_check(REG_NEXT_SEQ, 32'hFFFF, 3, $sformatf(
              "%s: NEXT_SEQ ahead of frame 3's marker (frame 2 accepted)", what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, $sformatf(
              "%s: CNT_DROP_CW ahead of frame 3's marker", what));
    reg_check(REG_CNT_DROP_BEAT, 32'hFFFF_FFFF, 0, $sformatf(
              "%s: CNT_DROP_BEAT ahead of frame 3's marker", what));

    // frame 3's codeword finds frames 0 and 1 decoding and frame 2 waiting
    sync_wait_item_beat(item[4], 2, 2 * period, what);
    reg_check(REG_NEXT_SEQ, 32'hFFFF, 3, $sformatf("%s: NEXT_SEQ ahead of frame 4's marker", what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 1, $sformatf(
              "%s: CNT_DROP_CW ahead of frame 4's marker (frame 3 dropped)", what));
    reg_check(REG_CNT_DROP_BEAT, 32'hFFFF_FFFF, codeword, $sformatf(
              "%s: CNT_DROP_BEAT ahead of frame 4's marker", what));

    // every buffer still held when frame 4's codeword starts
    sync_wait_item_beat(item[4], period - 1, 2 * period, what);
    check_eq(records_valid(), 0, $sformatf(
             "testbench, %s: a record before the last input beat, so a buffer may have come free",
             what));
    feed_wait_empty(2 * period);
    wait_cycles(100);
    sync_poll_stop();
    trace = sync_state_trace();
    $display("%s: STATUS.SYNC %s", what, trace);
    check(trace == "SEARCH VERIFY LOCK VERIFY LOCK", $sformatf("%s: STATUS.SYNC went %s", what,
                                                              trace));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 2, $sformatf(
              "%s: CNT_DROP_CW after the input (frames 3 and 4)", what));
    reg_check(REG_CNT_DROP_BEAT, 32'hFFFF_FFFF, 2 * codeword, $sformatf(
              "%s: CNT_DROP_BEAT after the input", what));

    // records of frames 0, 1 and 2, and none of the discarded provisional codeword
    foreach (frames[f]) begin
      if (f >= 3) continue;
      expected.push_back(frames[f]);
      kinds.push_back(SYNC_RECORD_SENT);
    end
    drain_records(300_000, count);
    consumer_stop();
    check_sequence(0, 0, 3, list);
    sync_check_records(list, kinds, expected, frames, job, what);
    if (list.size() == 3)
      check_eq(match_frame(list[2], frames, 0), 2, $sformatf(
               "%s: frame of the bytes of SEQ 2 (frame 2 expected)", what));
    reg_check(REG_NEXT_SEQ, 32'hFFFF, 3, $sformatf("%s: NEXT_SEQ at the end", what));
    reg_check(REG_CNT_RECORDS, 32'hFFFF_FFFF, 3, $sformatf("%s: CNT_RECORDS", what));
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 1, $sformatf("%s: CNT_LOCK", what));
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 0, $sformatf("%s: CNT_LOCK_LOSS", what));
    reg_check(REG_STATUS, 32'h3, SYNC_STATE_LOCK, $sformatf("%s: STATUS.SYNC at the end", what));
    free_frames(frames);
  endtask

  // the slot input stays ready in loopback and across the switches
  a_sync_slot_ready :
  assert property (@(posedge clk) disable iff (!rst_n) sync_watch_ready |-> slot_tready)
  else fail("sync: slot input not ready");
