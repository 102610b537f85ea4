  // datapath reset as seen at the slot input, whose ready is low exactly while it is asserted
  localparam int unsigned DP_RESET_CYCLES = 4;

  bit              dp_watch = 1'b0;
  bit              pready_in_reset = 1'b0;
  int unsigned     dp_low = 0;
  int unsigned     dp_windows = 0;
  longint unsigned dp_start_cycle = 0;
  longint unsigned dp_release_cycle = 0;
  longint unsigned dp_release_beats = 0;
  longint unsigned dp_start_data_beats = 0;
  bit              dp_tx_held = 1'b0;
  int unsigned     dp_tx_taken = 0;
  longint unsigned slot_taken = 0;
  longint unsigned data_taken = 0;
  longint unsigned frame_end_beat[$];
  longint unsigned frame_end_cycle[$];

  // the DMA's drain, from the soft-reset write to the datapath reset
  localparam int unsigned DRAIN_START = 4;
  bit              drain_on = 1'b0;
  longint unsigned drain_write_cycle = 0;
  int unsigned     drain_beats = 0;
  int unsigned     drain_cleared = 0;
  logic            aw_wait_prev = 1'b0;
  logic            w_wait_prev = 1'b0;
  logic      [1:0] tx_prev = 2'b00;

  // ports behind the datapath while its reset is asserted, and the first cycle after it
  always @(posedge clk) begin
    if (!rst_n) begin
      dp_low = 0;
      slot_taken = 0;
      data_taken = 0;
      if (psel && penable && pready) pready_in_reset = 1'b1;
    end else begin
      if (dp_watch && !slot_tready) begin
        if (dp_low == 0) begin
          dp_start_cycle = cycle;
          dp_start_data_beats = data_taken;
          dp_tx_held = tx_prev[1] && !tx_prev[0];
          dp_tx_taken = 0;
        end
        dp_low++;
        check(!data_tready, "soft reset: user frame input ready during the datapath reset");
        check(!awvalid && !wvalid, "soft reset: AWVALID or WVALID during the datapath reset");
        check(!tx_tvalid || dp_tx_held, "soft reset: encoded beat offered during the datapath reset");
        if (tx_tvalid && tx_tready) begin
          dp_tx_taken++;
          dp_tx_held = 1'b0;
        end
        if (!tx_tvalid) dp_tx_held = 1'b0;
      end else if (dp_watch && dp_low != 0) begin
        dp_windows++;
        check_eq(dp_low, DP_RESET_CYCLES, "soft reset: cycles of the datapath reset at o_slot_tready");
        check(dp_tx_taken <= 1, "soft reset: more than one encoded beat during the datapath reset");
        dp_release_cycle = cycle;
        dp_release_beats = slot_taken;
        check(slot_tvalid, "soft reset: no slot beat on offer in the first cycle after the reset");
        check(psel, "soft reset: no APB transfer in the first cycle after the reset");
        dp_low = 0;
      end
      if (dp_watch && psel && penable && pwrite && paddr == REG_CTRL && pwdata[2] && !drain_on &&
          slot_tready) begin
        drain_on = 1'b1;
        drain_write_cycle = cycle;
      end
      if (drain_on && !slot_tready) drain_on = 1'b0;
      if (drain_on && cycle >= drain_write_cycle + DRAIN_START) begin
        check(!awvalid || aw_wait_prev, "soft reset: a new burst started during the drain");
        if (wvalid && !w_wait_prev) begin
          check_eq(wstrb, 0, "soft reset: a write beat first offered during the drain with strobes set");
          drain_cleared++;
        end
        if (wvalid && wready) drain_beats++;
      end
      tx_prev = {tx_tvalid, tx_tready};
      aw_wait_prev = awvalid && !awready;
      w_wait_prev = wvalid && !wready;
      if (slot_ingest) begin
        slot_taken++;
        if (frame_end_beat.size() > frame_end_cycle.size() &&
            slot_taken == frame_end_beat[frame_end_cycle.size()])
          frame_end_cycle.push_back(cycle);
      end
      if (data_tvalid && data_tready) data_taken++;
    end
  end

  // the encoded output in the datapath reset, sampled between edges so that an assertion that
  // stops the run at the next edge still leaves it in the log
  always @(negedge clk) begin
    if (rst_n && dp_watch && !slot_tready && (tx_tvalid || tx_prev[1]))
      $display("%0d: datapath reset, encoded output valid %0b ready %0b (cycle before: valid %0b ready %0b)",
               cycle, tx_tvalid, tx_tready, tx_prev[1], tx_prev[0]);
  end

  // slot beat count at the end of each frame, for frames fed back to back from the first beat
  function automatic void plan_frame_ends(ref top_frame frames[$], input int first, input int count);
    longint unsigned total;
    frame_end_beat.delete();
    frame_end_cycle.delete();
    total = 0;
    for (int i = first; i < first + count; i++) begin
      total += frames[i].shape.frame_beats;
      frame_end_beat.push_back(total);
    end
  endfunction

  // cycle in which the ingest took the last beat of frame i
  task automatic wait_frame_end(input int i);
    while (frame_end_cycle.size() <= i) @(posedge clk);
  endtask

  // first frame whose first beat was taken at or after a slot beat count
  function automatic int first_frame_from(input longint unsigned beats);
    foreach (feed_item_start[i]) if (feed_item_start[i] >= beats) return i;
    return -1;
  endfunction

  // user frames offered to the encoder, and the index of the next one it is to encode
  top_frame enc_frames[$];
  localparam int unsigned USER_BEATS = 118;

  task automatic send_user_frames(input int count, input int first_seed);
    for (int i = 0; i < count; i++) begin
      top_frame frame;
      frame = new_frame(first_seed + i, 0, 0);
      enc_frames.push_back(frame);
      send_user_frame(frame);
    end
  endtask

  // after a soft reset the encoder drops the rest of the frame it was taking and encodes the
  // frames after it; the beats of a frame on the output when the reset began are cut short
  task automatic encoder_after_soft_reset(input int unsigned enc_base);
    int unsigned taken;
    int unsigned next;
    taken = int'(dp_start_data_beats);
    next = taken / USER_BEATS + ((taken % USER_BEATS != 0) ? 1 : 0);
    if (taken % USER_BEATS == 0)
      $display("%0d: soft reset between two user frames (%0d beats taken)", cycle, taken);
    else
      $display("%0d: soft reset in user frame %0d (beat %0d)", cycle, taken / USER_BEATS,
               taken % USER_BEATS);
    wait_cycles(3);
    check_eq(tx_wrong_beats, 0, "tx: beats of the frame cut by the soft reset differing from the model");
    $display("%0d: encoded output cut at beat %0d of its frame", cycle, tx_beat);
    tx_expected.delete();
    for (int i = enc_base + next; i < enc_frames.size(); i++) tx_expected.push_back(enc_frames[i]);
    tx_beat = 0;
    tx_wrong_beats = 0;
  endtask

  // records of one soft reset: the lost ones first, all below LOST_UPTO and covering every
  // accepted codeword not reported before, then the frames taken after the reset
  function automatic void check_soft_window(ref top_record list[$], input longint unsigned release_cycle,
                                            input longint unsigned next_release,
                                            input int unsigned lost_upto,
                                            input int unsigned next_lost_upto, input int first_after,
                                            ref top_frame frames[$], input string what);
    bit normal_seen;
    int unsigned lost;
    int unsigned reported_before;
    normal_seen = 1'b0;
    lost = 0;
    reported_before = 0;
    foreach (list[i]) begin
      if (list[i].cycle <= release_cycle) begin
        reported_before = list[i].seq() + 1;
        continue;
      end
      if (list[i].cycle > next_release) break;
      if (list[i].flag(F_LOST_RESET)) begin
        lost++;
        check(!normal_seen, $sformatf("%s: lost record seq %0d after a normal record", what,
                                      list[i].seq()));
        check(list[i].seq() < lost_upto, $sformatf("%s: lost record seq %0d not below LOST_UPTO %0d",
                                                   what, list[i].seq(), lost_upto));
      end else begin
        check(list[i].seq() >= lost_upto, $sformatf(
              "%s: record seq %0d below LOST_UPTO %0d reported normally after the reset", what,
              list[i].seq(), lost_upto));
        if (!normal_seen) begin
          int f;
          f = match_frame(list[i], frames, 0);
          check_eq(f, first_after, $sformatf(
                   "%s: first frame decoded after the reset (first frame taken after it)", what));
          check_eq(list[i].seq(), lost_upto, $sformatf("%s: SEQ of the first record after the reset",
                                                       what));
        end
        normal_seen = 1'b1;
      end
    end
    $display("%s: %0d records before the release, %0d lost to reset, LOST_UPTO %0d", what,
             reported_before, lost, lost_upto);
    check_eq(reported_before + lost, lost_upto, $sformatf(
             "%s: records before the reset and lost-to-reset records against LOST_UPTO", what));
    // a window shorter than a decode may end with its codewords lost to the next reset
    check(normal_seen || next_lost_upto > lost_upto, $sformatf(
          "%s: no codeword accepted after the reset", what));
  endfunction

  // every record that is not lost, by its bytes, against the model under its epoch's job
  function automatic void check_epochs(ref top_record list[$], ref top_frame frames[$],
                                       ref job_t jobs[$], input int unsigned lost_upto[$]);
    foreach (list[i]) begin
      int f;
      int epoch;
      if (list[i].flag(F_LOST_RESET)) continue;
      epoch = 0;
      foreach (lost_upto[r]) if (list[i].seq() >= lost_upto[r]) epoch = r + 1;
      f = match_frame(list[i], frames, 0);
      check(f >= 0, $sformatf("seq %0d: frame bytes match no frame sent", list[i].seq()));
      if (f >= 0)
        check_decoded(list[i], frames[f], jobs[epoch], list[i].seq(), $sformatf(
                      "seq %0d (frame %0d)", list[i].seq(), f));
    end
  endfunction

  // a soft reset written now, with APB reads back to back across it; returns LOST_UPTO
  task automatic soft_reset_now(output int unsigned lost_upto);
    logic [31:0] data;
    longint unsigned start;
    int unsigned windows;
    bit seen_clear;
    windows = dp_windows;
    drain_beats = 0;
    drain_cleared = 0;
    reader_stop = 1'b0;
    reader_seq.delete();
    reg_write(REG_CTRL, CTRL_ENABLE | CTRL_SOFT_RESET);
    fork
      apb_reader(REG_NEXT_SEQ);
      apb_reader(REG_CTRL);
    join_none
    start = cycle;
    while (dp_windows == windows && cycle - start < 50_000) @(posedge clk);
    check(dp_windows != windows, "soft reset: datapath reset not seen at the slot input");
    wait_cycles(8);
    reader_stop = 1'b1;
    apb_idle();
    lost_upto = reader_seq.size() != 0 ? reader_seq[$][15:0] : 0;
    reg_read(REG_NEXT_SEQ, data);
    check_eq(data[15:0], lost_upto, "NEXT_SEQ after the soft reset against the value read during it");
    reg_wait(REG_CTRL, CTRL_SOFT_RESET, 0, 20_000, "CTRL.SOFT_RESET cleared");
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_SOFT_DONE), 32'(1 << IRQ_SOFT_DONE),
              "IRQ_STATUS.SOFT_DONE");
    reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_SOFT_DONE));
    $display("%0d: soft reset written at %0d, datapath reset from %0d to %0d, LOST_UPTO %0d", cycle,
             drain_write_cycle, dp_start_cycle, dp_release_cycle, lost_upto);
    $display("drain: %0d write beats, %0d offered with strobes cleared", drain_beats, drain_cleared);
  endtask

  // the hard reset alone and then the soft reset alone, each in mid-traffic on every port
  task automatic test_reset();
    localparam int unsigned BEFORE = 6;
    localparam int unsigned AFTER = 12;
    localparam int unsigned USER_FRAMES = 8;
    localparam int KS = 1200;
    localparam int KB = 10;
    top_frame        frames[$];
    top_record       list  [$];
    job_t            jobs  [$];
    int unsigned     lost_upto[$];
    int unsigned     upto;
    int unsigned     count;
    int              first_after;
    int              first_decoded;
    longint unsigned enable_beat;
    int              item_base;
    longint unsigned pushed_base;
    longint unsigned release_cycle;
    longint unsigned start;
    logic     [31:0] data;
    logic            slverr;
    bit              write_in_reset;
    u_watchdog.set_limit(900_000);

    for (int i = 0; i < BEFORE + AFTER; i++) begin
      frames.push_back(new_frame(seed * 100 + i, (i % 3 == 1) ? KS : 0, KB));
      clean_marker(frames[i].h);
    end
    jobs.push_back(make_job(8'h71, 6, 1, apz_m_nominal_scale(KS, KB), apz_m_nominal_erase(KS), 0));
    jobs.push_back(make_job(8'h72, 6, 1, jobs[0].scale, jobs[0].erase, 0));
    axi_random(60, 150, 250);
    u_slot_source.gap_percent = 0;
    u_data_source.gap_percent = 90;
    setup_ring(8);
    push_job(make_job(8'h70, 6, 1, jobs[0].scale, jobs[0].erase, 0));
    set_encoder(MODE_M16, RATE_12);
    set_ctrl(1'b1, 1'b0);
    fork
      ring_consumer();
    join_none
    start_consumer();
    for (int i = 0; i < BEFORE; i++) feed_frame(frames[i].h);
    feed_on = 1'b1;
    send_user_frames(4, seed * 100 + 40);

    // hard reset while codewords fill and decode, a user frame encodes and bursts are out
    rng = rng_next(rng);
    wait_cycles(8_000 + rng % 6_000);
    consumer_stop();
    start = cycle;
    while (!(awvalid || wvalid) && cycle - start < 100_000) @(posedge clk);
    $display("%0d: hard reset with AWVALID %0b WVALID %0b, encoded output valid %0b, user beat %0d",
             cycle, awvalid, wvalid, tx_tvalid, data_taken);
    @(negedge clk);
    rst_n = 1'b0;
    hard_epoch++;
    first_burst = u_memory.bursts.size();
    wait_cycles(2);
    feed_on = 1'b0;
    feed_q.delete();
    feed_beat = -1;
    u_slot_source.clear();
    u_data_source.clear();
    tx_expected.delete();
    tx_beat = 0;
    tx_wrong_beats = 0;
    user_frames_sent = 1'b0;
    enc_frames.delete();

    // a write issued in the reset: lost when its access phase ends in the reset, else it acts.
    // an access already in its access phase when the reset came may have ended in its first cycle,
    // so the flag is cleared for the write alone
    pready_in_reset = 1'b0;
    fork
      begin
        u_apb.write(REG_IRQ_ENABLE, 32'h1FFF, 4'hF, slverr);
      end
    join_none
    wait_cycles(6);
    write_in_reset = pready_in_reset;
    $display("hard reset: PREADY %0b in an access phase during the reset", pready_in_reset);
    item_base = feed_item_start.size();
    pushed_base = feed_pushed;
    for (int i = BEFORE; i < BEFORE + AFTER; i++) feed_frame(frames[i].h);
    feed_on = 1'b1;
    ring_rd = 0;

    // an ID read and a slot beat in the first cycle after the reset
    @(negedge clk);
    fork
      begin
        u_apb.read(REG_ID, data, slverr);
        check(data == ID_VALUE && !slverr, $sformatf(
              "ID read in the first cycle after the hard reset: 0x%08h, PSLVERR %0b", data, slverr));
      end
    join_none
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    @(posedge clk);
    check(psel && penable, "hard reset: no APB access phase in the first cycle after the reset");
    check(slot_tvalid && slot_tready, "hard reset: slot beat not taken in the first cycle after the reset");
    apb_idle();
    reg_check(REG_IRQ_ENABLE, 32'hFFFF_FFFF, write_in_reset ? 32'h0 : 32'h1FFF,
              "IRQ_ENABLE after a write issued during the hard reset");
    reg_write(REG_IRQ_ENABLE, 0);
    reg_check(REG_CTRL, 32'hFFFF_FFFF, 0, "CTRL after the hard reset");
    reg_check(REG_ENC_CTRL, 32'hFFFF_FFFF, 32'h1000, "ENC_CTRL after the hard reset");
    reg_check(REG_NEXT_SEQ, 32'hFFFF_FFFF, 0, "NEXT_SEQ after the hard reset");
    reg_check(REG_OLDEST_SEQ, 32'hFFFF_FFFF, 0, "OLDEST_SEQ after the hard reset");
    reg_check(REG_RING_WR_IDX, 32'hFFFF_FFFF, 0, "RING_WR_IDX after the hard reset");
    reg_check(REG_JOB_STATUS, 32'hFFFF_FFFF, 0, "JOB_STATUS after the hard reset");
    reg_check(REG_CNT_RECORDS, 32'hFFFF_FFFF, 0, "CNT_RECORDS after the hard reset");
    setup_ring(8);
    push_job(jobs[0]);
    set_encoder(MODE_M16, RATE_12);
    set_ctrl(1'b1, 1'b0);
    enable_beat = slot_taken;
    $display("hard reset: CTRL.ENABLE set at slot beat %0d", enable_beat);
    start_consumer();
    send_user_frames(USER_FRAMES, seed * 100 + 50);
    dp_watch = 1'b1;

    // soft reset while a user frame is taken, codewords decode and records are written
    rng = rng_next(rng);
    wait_cycles(20_000 + rng % 6_000);
    start = cycle;
    while ((data_taken % USER_BEATS == 0 || !(awvalid || wvalid)) && cycle - start < 100_000)
      @(posedge clk);
    consumer_stop();
    push_job(jobs[1]);
    $display("%0d: soft reset with AWVALID %0b WVALID %0b, user beat %0d", cycle, awvalid, wvalid,
             data_taken);
    soft_reset_now(upto);
    lost_upto.push_back(upto);
    release_cycle = dp_release_cycle;
    encoder_after_soft_reset(0);
    reg_check(REG_JOB_STATUS, 32'h0300_FF03, {6'd0, 2'(END_SOFT_RESET), 8'd0, jobs[1].id, 8'd1},
              "JOB_STATUS after the soft reset");
    start_consumer();
    send_user_frames(1, seed * 100 + 60);
    feed_wait_empty(300_000);
    drain_records(200_000, count);
    while (tx_expected.size() != 0 && cycle - release_cycle < 200_000) @(posedge clk);
    check_eq(tx_expected.size(), 0, "tx: user frames not encoded after the soft reset");
    consumer_stop();

    // records of the epoch: the first frame after the hard reset first, then the soft reset
    check_sequence(hard_epoch, 0, count, list);
    // a codeword whose marker passed before CTRL.ENABLE is not accepted (interface specification, Slot input)
    first_decoded = (enable_beat > frames[BEFORE].shape.marker_beats) ? BEFORE + 1 : BEFORE;
    if (list.size() != 0)
      check_eq(match_frame(list[0], frames, 0), first_decoded, "first frame decoded after the hard reset");
    first_after = first_frame_from(dp_release_beats + pushed_base);
    if (first_after >= 0) first_after = first_after - item_base + BEFORE;
    check_soft_window(list, release_cycle, cycle, upto, upto, first_after, frames, "soft reset");
    check_epochs(list, frames, jobs, lost_upto);
    $display("%0d encoded frames checked", tx_frames_checked);
    free_frames(frames);
  endtask

  // soft resets with an address raised and held, or write beats owed, and responses held
  // back so that they return after the reset; the last one meets a slave that answers within
  // two cycles
  task automatic test_soft_reset();
    localparam int unsigned RESETS = 4;
    localparam int unsigned SEGMENT = 4;
    localparam int unsigned AW_HOLD = 400;
    localparam int unsigned W_HOLD = 300;
    localparam int unsigned B_HOLD = 2_500;
    top_frame        frames[$];
    top_record       list  [$];
    job_t            jobs  [$];
    int unsigned     lost_upto[$];
    longint unsigned release_cycle[RESETS];
    longint unsigned start_cycle[RESETS];
    longint unsigned release_beats[RESETS];
    int unsigned     count;
    int unsigned     late;
    int unsigned     upto;
    u_watchdog.set_limit(1_500_000);

    for (int i = 0; i < (RESETS + 1) * SEGMENT + 2; i++)
      frames.push_back(new_frame(seed * 100 + i, 0, 0));
    for (int r = 0; r <= RESETS; r++) jobs.push_back(make_job(8'(8'h80 + r), 3, 0, 16, 40, 0));
    axi_random(70, 100, 200);
    u_slot_source.gap_percent = 0;
    setup_ring(8);
    push_job(jobs[0]);
    reg_write(REG_CTRL, CTRL_ENABLE);
    fork
      ring_consumer();
    join_none
    start_consumer();
    foreach (frames[i]) feed_frame(frames[i].h);
    feed_on = 1'b1;
    dp_watch = 1'b1;

    for (int r = 0; r < RESETS; r++) begin
      longint unsigned start;
      rng = rng_next(rng);
      wait_cycles(10_000 + rng % 14_000);
      consumer_stop();
      push_job(jobs[r+1]);
      if (r == RESETS - 1) begin
        // writes in flight to a slave that answers every address and beat within two cycles
        u_memory.ready_wait_max = 2;
        start = cycle;
        while (!(awvalid || wvalid) && cycle - start < 100_000) @(posedge clk);
        check(awvalid || wvalid, "soft reset: no write in flight");
      end else if (r % 2 == 0) begin
        // an address raised and held by the interconnect
        u_memory.aw_stall = 1'b1;
        start = cycle;
        while (!awvalid && cycle - start < 100_000) @(posedge clk);
        check(awvalid, "soft reset: no address raised");
        fork
          begin
            wait_cycles(AW_HOLD);
            u_memory.aw_stall = 1'b0;
          end
        join_none
      end else begin
        // write beats owed and held by the interconnect
        u_memory.w_stall = 1'b1;
        start = cycle;
        while (!wvalid && cycle - start < 100_000) @(posedge clk);
        check(wvalid, "soft reset: no write beat offered");
        fork
          begin
            wait_cycles(W_HOLD);
            u_memory.w_stall = 1'b0;
          end
        join_none
      end
      u_memory.stall_b(B_HOLD);
      $display("%0d: soft reset %0d with AWVALID %0b AWREADY %0b WVALID %0b WREADY %0b", cycle, r,
               awvalid, awready, wvalid, wready);
      soft_reset_now(upto);
      u_memory.ready_wait_max = 0;
      lost_upto.push_back(upto);
      release_cycle[r] = dp_release_cycle;
      start_cycle[r] = dp_start_cycle;
      release_beats[r] = dp_release_beats;
      start_consumer();
    end
    feed_wait_empty(400_000);
    drain_records(300_000, count);
    consumer_stop();

    check_sequence(0, 0, count, list);
    for (int r = 0; r < RESETS; r++) begin
      check_soft_window(list, release_cycle[r], (r + 1 < RESETS) ? release_cycle[r+1] : cycle,
                        lost_upto[r], (r + 1 < RESETS) ? lost_upto[r+1] : lost_upto[r],
                        first_frame_from(release_beats[r]), frames,
                        $sformatf("soft reset %0d", r));
    end
    check_epochs(list, frames, jobs, lost_upto);

    // responses of bursts issued before each reset that returned after it
    late = 0;
    foreach (u_memory.bursts[i]) begin
      for (int r = 0; r < RESETS; r++) begin
        if (u_memory.bursts[i].aw_cycle < start_cycle[r] &&
            u_memory.bursts[i].b_cycle > release_cycle[r] &&
            u_memory.bursts[i].b_cycle != u_memory.NEVER)
          late++;
      end
    end
    $display("%0d responses returned after the soft reset of their burst", late);
    check(late != 0, "soft reset: no response held past a reset");
    reg_check(REG_CNT_RECORDS, 32'hFFFF_FFFF, count, "CNT_RECORDS");
    free_frames(frames);
  endtask

  // the first codeword after the hard reset, and buffers freed by early CRC stops while the
  // next codeword still fills; once from the start and once after a hard reset in mid-traffic
  task automatic test_first_cw();
    localparam int KS = 1200;
    localparam int KB = 10;
    localparam int KS_WEAK = 500;
    localparam int LIMIT = 8;
    localparam int FRAMES = 10;
    top_frame    frames[$];
    top_record   list  [$];
    job_t        job;
    int unsigned count;
    int unsigned freed_early;
    logic [31:0] data;
    string       roles;
    u_watchdog.set_limit(1_200_000);

    // pairs of clean frames between noisy ones, and a weak one at the end; the second clean
    // frame of a pair has no slow codeword ahead of it, so its record is not held back
    roles = "nccnccnccw";
    job = make_job(8'h91, LIMIT, 1, apz_m_nominal_scale(KS, KB), apz_m_nominal_erase(KS), 0);
    for (int epoch = 0; epoch < 2; epoch++) begin
      for (int i = 0; i < FRAMES; i++) begin
        int ks;
        top_frame frame;
        case (roles[i])
          "c": ks = 0;
          "w": ks = KS_WEAK;
          default: ks = KS;
        endcase
        frame = new_frame(seed * 100 + epoch * 50 + i, ks, KB);
        clean_marker(frame.h);
        frame.decode(job);
        frames.push_back(frame);
        $display("frame %0d: role %s, model iterations %0d, crc %0b", frames.size() - 1,
                 roles.substr(i, i), frame.iters, frame.crc);
        if (roles[i] == "c") check(frame.iters == 1, "input: clean frame not passing at iteration 1");
        if (roles[i] == "n") check(frame.iters > 1, "input: noisy frame passing at iteration 1");
        if (roles[i] == "w") check(frame.iters == LIMIT, "input: weak frame stopping early");
      end
    end

    axi_random(90, 5, 10);
    u_slot_source.gap_percent = 0;
    setup_ring(16);
    push_job(job);
    reg_write(REG_CTRL, CTRL_ENABLE);
    fork
      ring_consumer();
    join_none
    start_consumer();
    for (int i = 0; i < FRAMES; i++) feed_frame(frames[i].h);
    plan_frame_ends(frames, 0, FRAMES);
    feed_on = 1'b1;

    for (int epoch = 0; epoch < 2; epoch++) begin
      int base;
      base = epoch * FRAMES;
      feed_wait_empty(600_000);
      drain_records(400_000, count);
      consumer_stop();
      check_sequence(hard_epoch, 0, count, list);
      reg_read(REG_CNT_DROP_CW, data);
      $display("epoch %0d: %0d records, %0d codewords dropped", epoch, count, data);
      check_eq(count, FRAMES, "records of the frames sent");
      check_eq(data, 0, "CNT_DROP_CW");
      freed_early = 0;
      foreach (list[i]) begin
        if (i >= FRAMES) break;
        check_decoded(list[i], frames[base+i], job, i, $sformatf("epoch %0d seq %0d (%s)", epoch, i,
                      roles.substr(i, i)));
        // a clean codeword's record before the last beat of the noisy frame behind it
        if (roles[i] == "c" && i + 1 < FRAMES && roles[i+1] == "n" &&
            frame_end_cycle.size() > i + 1 && list[i].cycle < frame_end_cycle[i+1])
          freed_early++;
      end
      $display("epoch %0d: %0d clean codewords reported while the next one filled", epoch,
               freed_early);
      check(freed_early >= 1, "no clean codeword reported while the next codeword filled");
      if (epoch == 1) break;

      // hard reset in mid-traffic, then the same roles again from the first codeword
      for (int i = 0; i < FRAMES; i++) feed_frame(frames[i].h);
      feed_on = 1'b1;
      start_consumer();
      wait_cycles(7_000);
      consumer_stop();
      $display("%0d: hard reset", cycle);
      hard_reset_restart(job, frames, FRAMES, FRAMES);
      plan_frame_ends(frames, FRAMES, FRAMES);
      start_consumer();
    end
    free_frames(frames);
  endtask
