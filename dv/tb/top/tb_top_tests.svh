  task automatic axi_random(input int unsigned ready_percent, input int unsigned delay,
                            input int unsigned jitter);
    u_memory.aw_ready_percent = ready_percent;
    u_memory.w_ready_percent = ready_percent;
    u_memory.b_valid_percent = ready_percent;
    u_memory.resp_delay = delay;
    u_memory.resp_jitter = jitter;
  endtask

  task automatic start_consumer();
    consumer_on = 1'b1;
  endtask

  // waits until every accepted codeword has its record
  task automatic drain_records(input longint unsigned timeout, output int unsigned count);
    logic [31:0] next_seq;
    logic [31:0] oldest_seq;
    longint unsigned start;
    start = cycle;
    do begin
      wait_cycles(200);
      reg_read(REG_NEXT_SEQ, next_seq);
      reg_read(REG_OLDEST_SEQ, oldest_seq);
    end while ((records_valid() != next_seq[15:0] || oldest_seq != next_seq) &&
               cycle - start < timeout);
    wait_cycles(200);
    count = next_seq[15:0];
    check_eq(records_valid(), count, "records against NEXT_SEQ after the input ended");
    check_eq(oldest_seq, next_seq, "OLDEST_SEQ against NEXT_SEQ after the last record");
  endtask

  // records of clean frames identified by their bytes, in frame order, each against the model
  function automatic void check_by_content(ref top_record list[$], ref top_frame frames[$],
                                           input job_t job, input int unsigned first_seq);
    int last;
    last = -1;
    foreach (list[i]) begin
      int f;
      if (list[i].flag(F_LOST_RESET)) continue;
      f = match_frame(list[i], frames, last + 1);
      check(f >= 0, $sformatf("seq %0d: frame bytes match no later frame sent", list[i].seq()));
      if (f >= 0) begin
        check_decoded(list[i], frames[f], job, list[i].seq(), $sformatf("seq %0d (frame %0d)",
                      list[i].seq(), f));
        last = f;
      end
    end
  endfunction

  task automatic test_smoke();
    localparam int unsigned FRAMES = 3;
    top_frame    frames[$];
    top_record   list  [$];
    job_t        job;
    logic [31:0] data;
    logic        slverr;
    u_watchdog.set_limit(200_000);

    reg_check(REG_ID, 32'hFFFF_FFFF, ID_VALUE, "ID register");
    u_apb.read(REG_UNMAPPED, data, slverr);
    check(slverr && data == 0, "unmapped read: PSLVERR and data 0");
    check_eq(slot_tready, 1, "slot input ready after reset");

    setup_ring(16);
    job = make_job(8'd5, 8, 1, 16, 40, FRAMES);
    push_job(job);
    reg_write(REG_CTRL, CTRL_ENABLE);
    for (int i = 0; i < FRAMES; i++) begin
      frames.push_back(new_frame(i + 1, 0, 0));
      feed_frame(frames[i].h);
    end
    feed_on = 1'b1;
    wait_records(FRAMES, 100_000, "smoke");
    check_sequence(0, 0, FRAMES, list);
    foreach (list[i]) begin
      check_decoded(list[i], frames[i], job, i, $sformatf("seq %0d", i));
      check(list[i].flag(F_GOOD), $sformatf("seq %0d: clean codeword not good", i));
    end
  endtask

  // noisy codewords back to back with gaps, against the fixed-point model
  task automatic test_decode();
    localparam int unsigned FRAMES = 6;
    localparam int unsigned WEAK = 3;
    localparam int KS = 1200;
    localparam int KB = 10;
    localparam int KS_WEAK = 900;
    top_frame    frames[$];
    top_record   list  [$];
    job_t        job;
    int unsigned good;
    int unsigned misses;
    int unsigned most_iters;
    int          acq_thr;
    int          lock_thr;
    u_watchdog.set_limit(400_000);
    acq_thr = acq_threshold(MODE_M16);
    lock_thr = lock_threshold(MODE_M16);

    job = make_job(8'h31, 8, 1, apz_m_nominal_scale(KS, KB), apz_m_nominal_erase(KS), FRAMES);
    good = 0;
    misses = 0;
    most_iters = 0;
    for (int i = 0; i < FRAMES; i++) begin
      frames.push_back(new_frame(seed * 100 + i, (i == WEAK) ? KS_WEAK : KS, KB));
      frames[i].decode(job);
      if (frames[i].crc && frames[i].ovf == 0) good++;
      if (frames[i].iters > most_iters) most_iters = frames[i].iters;
      $display("frame %0d: model iterations %0d, crc %0b, overflowed symbols %0d, marker hits %0d",
               i, frames[i].iters, frames[i].crc, frames[i].ovf, marker_hits(frames[i]));
      misses = (marker_hits(frames[i]) >= lock_thr) ? 0 : misses + 1;
      check(misses < LOSS_COUNT, "input: marker misses would drop lock");
    end
    check(marker_hits(frames[0]) >= acq_thr && marker_hits(frames[1]) >= lock_thr,
          "input: first two markers below the acquisition and lock thresholds");
    check(most_iters > 2 && good > 0 && good < FRAMES, "input: no codeword needing iterations, or no failing one");

    axi_random(60, 10, 60);
    u_slot_source.gap_percent = 25;
    setup_ring(4);
    push_job(job);
    reg_write(REG_CTRL, CTRL_ENABLE);
    fork
      ring_consumer();
    join_none
    start_consumer();
    foreach (frames[i]) feed_frame(frames[i].h);
    feed_on = 1'b1;

    wait_records(FRAMES, 300_000, "decode");
    consumer_stop();
    wait_cycles(50);
    check_sequence(0, 0, FRAMES, list);
    foreach (list[i]) check_decoded(list[i], frames[i], job, i, $sformatf("seq %0d", i));

    reg_check(REG_CNT_RECORDS, 32'hFFFF_FFFF, FRAMES, "CNT_RECORDS");
    reg_check(REG_CNT_GOOD, 32'hFFFF_FFFF, good, "CNT_GOOD");
    reg_check(REG_CNT_FAILED, 32'hFFFF_FFFF, FRAMES - good, "CNT_FAILED");
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, "CNT_DROP_CW");
    reg_check(REG_NEXT_SEQ, 32'hFFFF, FRAMES, "NEXT_SEQ");
    reg_check(REG_OLDEST_SEQ, 32'hFFFF, FRAMES, "OLDEST_SEQ");
    reg_check(REG_JOB_STATUS, 32'h07FF_00FF, {5'd0, 1'b1, 2'd0, job.id, 16'd0},
              "JOB_STATUS after the count");
  endtask

  // write channel held while codewords keep arriving
  task automatic test_axi_stall();
    localparam int unsigned FRAMES = 36;
    localparam int unsigned W_STALL = 50_000;
    localparam int unsigned AW_STALL = 30_000;
    localparam int unsigned B_STALL = 20_000;
    top_frame    frames[$];
    top_record   list  [$];
    job_t        job;
    int unsigned count;
    logic [31:0] drops;
    logic [31:0] drop_beats;
    u_watchdog.set_limit(600_000);

    job = make_job(8'h41, 8, 1, 16, 40, 0);
    for (int i = 0; i < FRAMES; i++) frames.push_back(new_frame(seed * 100 + i, 0, 0));
    axi_random(70, 0, 30);
    u_slot_source.gap_percent = 0;
    setup_ring(8);
    push_job(job);
    reg_write(REG_CTRL, CTRL_ENABLE);
    fork
      ring_consumer();
    join_none
    start_consumer();
    foreach (frames[i]) feed_frame(frames[i].h);
    feed_on = 1'b1;

    wait_records(2, 100_000, "before the stall");
    $display("%0d: write data stalled for %0d cycles", cycle, W_STALL);
    u_memory.stall_w(W_STALL);
    wait_cycles(W_STALL);
    count = records_valid();
    wait_records(count + 3, 100_000, "after the write data stall");
    $display("%0d: write address stalled for %0d cycles", cycle, AW_STALL);
    u_memory.stall_aw(AW_STALL);
    wait_cycles(AW_STALL);
    count = records_valid();
    wait_records(count + 3, 100_000, "after the write address stall");
    $display("%0d: write responses stalled for %0d cycles", cycle, B_STALL);
    u_memory.stall_b(B_STALL);
    wait_cycles(B_STALL);
    feed_wait_empty(200_000);
    drain_records(200_000, count);
    consumer_stop();

    check_sequence(0, 0, count, list);
    check_by_content(list, frames, job, 0);
    reg_read(REG_CNT_DROP_CW, drops);
    reg_read(REG_CNT_DROP_BEAT, drop_beats);
    $display("%0d records, %0d codewords dropped, %0d beats dropped", count, drops, drop_beats);
    check(drops != 0, "no codeword dropped during the stalls");
    check_eq(count + drops, FRAMES, "records and dropped codewords against the frames sent");
    check_eq(drop_beats, drops * codeword_beats(MODE_M16), "CNT_DROP_BEAT against CNT_DROP_CW");
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_DROP), 32'(1 << IRQ_DROP), "IRQ_STATUS.DROP");
    reg_check(REG_CNT_RECORDS, 32'hFFFF_FFFF, count, "CNT_RECORDS");
  endtask

  // two readers keep the APB busy in every cycle while a soft reset runs
  bit          reader_stop = 1'b0;
  logic [31:0] reader_seq  [$];

  task automatic apb_reader(input logic [11:0] addr);
    while (!reader_stop) begin
      logic [31:0] data;
      reg_read(addr, data);
      if (addr == REG_NEXT_SEQ) reader_seq.push_back(data);
    end
  endtask

  task automatic soft_reset(input job_t next_job, input logic [7:0] old_id, ref top_frame frames[$],
                            input int first, input int count, input int unsigned hold_responses,
                            output longint unsigned release_cycle, output int unsigned lost_upto);
    longint unsigned start;
    logic [31:0] data;
    consumer_stop();
    push_job(next_job);
    reg_check(REG_JOB_STATUS, 32'h3, 2, "JOB_STATUS.COUNT with a job waiting");
    feed_stop();
    if (hold_responses != 0) u_memory.stall_b(hold_responses);
    reg_write(REG_CTRL, CTRL_ENABLE | CTRL_SOFT_RESET);
    start = cycle;
    while (slot_tready && cycle - start < 50_000) @(posedge clk);
    check(!slot_tready, "soft reset: slot input never left ready");
    check(!data_tready, "soft reset: user frame input ready during the datapath reset");

    // the next frame's first beat waits on the port through the datapath reset
    for (int i = first; i < first + count; i++) feed_frame(frames[i].h);
    feed_on = 1'b1;
    reader_stop = 1'b0;
    reader_seq.delete();
    fork
      apb_reader(REG_NEXT_SEQ);
      apb_reader(REG_CTRL);
    join_none
    start = cycle;
    @(posedge clk);
    while (!slot_tready && cycle - start < 100) @(posedge clk);
    release_cycle = cycle;
    check(slot_tready, "soft reset: slot input not ready again");
    check(slot_tvalid, "soft reset: no slot beat offered in the first cycle after the reset");
    check(psel, "soft reset: no APB access in the first cycle after the reset");
    wait_cycles(6);
    reader_stop = 1'b1;
    apb_idle();
    wait_cycles(2);
    lost_upto = reader_seq.size() != 0 ? reader_seq[0][15:0] : 0;
    foreach (reader_seq[i])
      check_eq(reader_seq[i][15:0], lost_upto, "NEXT_SEQ changed during the soft reset");

    reg_wait(REG_CTRL, CTRL_SOFT_RESET, 0, 20_000, "CTRL.SOFT_RESET cleared");
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_SOFT_DONE), 32'(1 << IRQ_SOFT_DONE),
              "IRQ_STATUS.SOFT_DONE");
    reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_SOFT_DONE));
    reg_read(REG_JOB_STATUS, data);
    check_eq(data[1:0], 1, "JOB_STATUS.COUNT after the soft reset");
    check_eq(data[15:8], next_job.id, "JOB_STATUS.HEAD_JOB after the soft reset");
    check_eq(data[23:16], old_id, "JOB_STATUS.LAST_JOB after the soft reset");
    check_eq(data[25:24], END_SOFT_RESET, "JOB_STATUS.LAST_END after the soft reset");
    $display("%0d: soft reset released at %0d, LOST_UPTO %0d", cycle, release_cycle, lost_upto);
    start_consumer();
  endtask

  // soft resets at random points, then a hard reset, each followed by traffic
  task automatic test_resets();
    localparam int unsigned SOFT_RESETS = 3;
    localparam int unsigned SEGMENT = 6;
    localparam int unsigned RESPONSE_HOLD = 3_000;
    top_frame        frames       [$];
    top_record       list         [$];
    job_t            job;
    job_t            jobs         [$];
    longint unsigned release_cycle[SOFT_RESETS];
    int unsigned     lost_upto    [SOFT_RESETS];
    int unsigned     segment_first[SOFT_RESETS+2];
    int unsigned     count;
    int              next_frame;
    logic     [31:0] data;
    logic            slverr;
    longint unsigned start;
    int              period;
    int              marker;
    u_watchdog.set_limit(900_000);
    period = frame_beats(MODE_M16);
    marker = marker_beats(MODE_M16);

    for (int i = 0; i < (SOFT_RESETS + 2) * SEGMENT; i++)
      frames.push_back(new_frame(seed * 100 + i, 0, 0));
    axi_random(60, 150, 250);
    u_slot_source.gap_percent = 10;
    setup_ring(8);
    job = make_job(8'h50, 4, 1, 16, 40, 0);
    jobs.push_back(job);
    push_job(job);
    reg_write(REG_CTRL, CTRL_ENABLE);
    fork
      ring_consumer();
    join_none
    start_consumer();
    segment_first[0] = 0;
    for (int i = 0; i < SEGMENT; i++) feed_frame(frames[i].h);
    feed_on = 1'b1;
    next_frame = SEGMENT;

    // soft resets
    for (int r = 0; r < SOFT_RESETS; r++) begin
      job_t next_job;
      rng = rng_next(rng);
      wait_cycles(6_000 + rng % 9_000);
      $display("%0d: soft reset %0d", cycle, r);
      next_job = make_job(8'(8'h51 + r), 4, 1, 16, 40, 0);
      segment_first[r+1] = next_frame;
      // the last one meets a slave that answers within two cycles, for the bound of 205 cycles
      if (r == SOFT_RESETS - 1) u_memory.ready_wait_max = 2;
      soft_reset(next_job, jobs[r].id, frames, next_frame, SEGMENT, (r == 1) ? RESPONSE_HOLD : 0,
                 release_cycle[r], lost_upto[r]);
      u_memory.ready_wait_max = 0;
      jobs.push_back(next_job);
      next_frame += SEGMENT;
    end
    feed_wait_empty(200_000);
    drain_records(200_000, count);
    consumer_stop();

    // contiguous, once each, lost records only below the captured value
    check_sequence(0, 0, count, list);
    begin
      int unsigned lost;
      int unsigned replaced;
      lost = 0;
      replaced = 0;
      foreach (list[i]) if (list[i].flag(F_LOST_RESET)) lost++;
      foreach (records[i]) if (records[i].superseded) replaced++;
      $display("%0d records after %0d soft resets, %0d lost to reset, %0d status writes replaced",
               count, SOFT_RESETS, lost, replaced);
      check(lost != 0, "no lost-to-reset record in the soft resets");
    end
    for (int r = 0; r < SOFT_RESETS; r++) begin
      bit normal_seen;
      normal_seen = 1'b0;
      foreach (list[i]) begin
        if (list[i].cycle <= release_cycle[r]) continue;
        if (r + 1 < SOFT_RESETS && list[i].cycle > release_cycle[r+1]) break;
        if (list[i].flag(F_LOST_RESET)) begin
          check(!normal_seen, $sformatf("reset %0d: lost record seq %0d after a normal record", r,
                                        list[i].seq()));
          check(list[i].seq() < lost_upto[r], $sformatf(
                "reset %0d: lost record seq %0d not below LOST_UPTO %0d", r, list[i].seq(),
                lost_upto[r]));
        end else begin
          if (!normal_seen) begin
            int f;
            check(list[i].seq() == lost_upto[r], $sformatf(
                  "reset %0d: first record after the lost ones has seq %0d, LOST_UPTO %0d", r,
                  list[i].seq(), lost_upto[r]));
            f = match_frame(list[i], frames, 0);
            check_eq(f, segment_first[r+1], $sformatf(
                     "reset %0d: first decoded frame after the reset (its first beat offered in the first cycle)",
                     r));
          end
          normal_seen = 1'b1;
        end
      end
      check(normal_seen, $sformatf("reset %0d: no codeword decoded after the reset", r));
    end
    foreach (list[i]) begin
      int f;
      int epoch;
      if (list[i].flag(F_LOST_RESET)) begin
        check(list[i].cycle > release_cycle[0], $sformatf(
              "lost record seq %0d before the first soft reset", list[i].seq()));
        continue;
      end
      epoch = 0;
      for (int r = 0; r < SOFT_RESETS; r++) if (list[i].seq() >= lost_upto[r]) epoch = r + 1;
      f = match_frame(list[i], frames, 0);
      check(f >= 0, $sformatf("seq %0d: frame bytes match no frame sent", list[i].seq()));
      if (f >= 0)
        check_decoded(list[i], frames[f], jobs[epoch], list[i].seq(), $sformatf(
                      "seq %0d (frame %0d)", list[i].seq(), f));
    end

    // hard reset in mid-traffic
    segment_first[SOFT_RESETS+1] = next_frame;
    for (int i = next_frame; i < next_frame + SEGMENT; i++) feed_frame(frames[i].h);
    feed_on = 1'b1;
    start_consumer();
    rng = rng_next(rng);
    wait_cycles(5_000 + rng % 8_000);
    consumer_stop();
    $display("%0d: hard reset", cycle);
    @(negedge clk);
    rst_n = 1'b0;
    hard_epoch++;
    first_burst = u_memory.bursts.size();
    wait_cycles(2);
    feed_on = 1'b0;
    feed_q.delete();
    feed_beat = -1;
    u_slot_source.clear();
    u_slot_source.gap_percent = 0;
    wait_cycles(8);
    for (int i = next_frame; i < next_frame + SEGMENT; i++) feed_frame(frames[i].h);
    feed_on = 1'b1;
    ring_rd = 0;

    // an ID read whose access phase is the first cycle after the reset, and a beat in that cycle
    @(negedge clk);
    fork
      begin
        u_apb.read(REG_ID, data, slverr);
        check(data == ID_VALUE && !slverr, $sformatf(
              "ID read in the first cycle after the hard reset: 0x%08h, PSLVERR %0b", data,
              slverr));
      end
    join_none
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    start = slot_beats;
    @(posedge clk);
    check(psel && penable, "hard reset: no APB access phase in the first cycle after the reset");
    check(slot_tvalid && slot_tready, "hard reset: slot beat not taken in the first cycle after the reset");
    apb_idle();

    // the job from the reset values, pushed before the first marker ends
    reg_check(REG_CTRL, 32'hFFFF_FFFF, 0, "CTRL after the hard reset");
    reg_check(REG_JOB_STATUS, 32'hFFFF_FFFF, 0, "JOB_STATUS after the hard reset");
    reg_write(REG_JOB_CMD, CMD_PUSH);
    reg_write(REG_CTRL, CTRL_ENABLE);
    reg_write(REG_RING_BASE_LO, 32'(RING_BASE));
    reg_write(REG_RING_ENTRIES, ring_entries);
    reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_LOCK));
    reg_check(REG_NEXT_SEQ, 32'hFFFF_FFFF, 0, "NEXT_SEQ after the hard reset");
    reg_check(REG_RING_WR_IDX, 32'hFFFF_FFFF, 0, "RING_WR_IDX after the hard reset");
    reg_check(REG_JOB_STATUS, 32'hFFFF_FFFF, 1, "JOB_STATUS after the push");
    job = make_job(8'h00, 8, 1, 16, 40, 0);
    start_consumer();
    count = irq_rises;
    while (irq_rises == count && slot_beats - start < 3 * period) @(posedge clk);
    check(irq_rises != count, "hard reset: no lock after the reset");
    $display("lock after the hard reset at beat %0d", irq_rise_beats - start);
    check(irq_rise_beats - start >= period + marker &&
          irq_rise_beats - start <= period + marker + LOCK_LATENCY, $sformatf(
          "hard reset: lock at beat %0d, expected at the second marker (beat %0d)",
          irq_rise_beats - start, period + marker));
    feed_wait_empty(200_000);
    drain_records(200_000, count);
    consumer_stop();
    check_sequence(1, 0, count, list);
    check_eq(count, SEGMENT, "records after the hard reset");
    foreach (list[i]) begin
      check_decoded(list[i], frames[segment_first[SOFT_RESETS+1]+i], job, i, $sformatf(
                    "after the hard reset: seq %0d", i));
    end
  endtask

  // error paths and special codewords under one job
  task automatic test_errors();
    localparam int KS = 1200;
    localparam int KB = 10;
    localparam int KS_WEAK = 700;
    localparam int LIMIT = 6;
    localparam int OVF_SYMBOL = 500;
    localparam int INJECT_AFTER = 1_500;
    localparam int CLEAN = 0;
    localparam int DED = 1;
    localparam int AFTER_DED = 2;
    localparam int OVERFLOW = 3;
    localparam int MARKER_BURST = 4;
    localparam int ERASED = 5;
    localparam int LAST = 6;
    localparam int FRAMES = 7;
    top_frame    frames[$];
    top_record   list  [$];
    job_t        job;
    logic [31:0] data;
    u_watchdog.set_limit(400_000);

    job = make_job(8'h61, LIMIT, 1, apz_m_nominal_scale(KS, KB), apz_m_nominal_erase(KS), 0);
    for (int i = 0; i < FRAMES; i++)
      frames.push_back(new_frame(seed * 100 + i, (i == DED) ? KS_WEAK : 0, KB));
    clean_marker(frames[DED].h);
    begin
      int h;
      int pulse;
      h = frames[OVERFLOW].h;
      pulse = apz_m_sym_slot(h, OVF_SYMBOL);
      for (int k = 1; k <= NZ_MAX; k++) begin
        int slot;
        slot = (pulse + k) % ppm_order(frames[OVERFLOW].mode);
        apz_m_set_rx(h, frames[OVERFLOW].slot_beat(OVF_SYMBOL, slot), slot % LANES, 1, 0);
      end
    end
    erase_beats(frames[MARKER_BURST].h, 4, frames[MARKER_BURST].shape.marker_beats + 12);
    erase_beats(frames[ERASED].h, frames[ERASED].shape.marker_beats,
                frames[ERASED].shape.frame_beats - 1);
    foreach (frames[i]) begin
      frames[i].decode(job);
      $display("frame %0d: model iterations %0d, crc %0b, overflowed symbols %0d, marker hits %0d",
               i, frames[i].iters, frames[i].crc, frames[i].ovf, marker_hits(frames[i]));
    end
    check(frames[CLEAN].iters == 1 && frames[CLEAN].crc, "input: clean codeword not passing at iteration 1");
    check(frames[DED].iters == LIMIT, "input: weak codeword stops before the limit");
    check(frames[OVERFLOW].ovf == 1, "input: overflow codeword without one overflowed symbol");
    check(marker_hits(frames[MARKER_BURST]) < lock_threshold(MODE_M16),
          "input: erasure burst leaves the marker hit");
    check(frames[ERASED].iters == LIMIT && !frames[ERASED].crc, "input: all-erased codeword passes");

    axi_random(80, 5, 20);
    u_slot_source.gap_percent = 0;
    setup_ring(16);
    push_job(job);
    reg_write(REG_IRQ_STATUS, 32'h1FFF);
    reg_write(REG_CTRL, CTRL_ENABLE);
    foreach (frames[i]) feed_frame(frames[i].h);
    feed_on = 1'b1;

    // a double flip into the extrinsic memory while the weak codeword decodes
    while (feed_items_done < DED + 1) @(posedge clk);
    wait_cycles(INJECT_AFTER);
    $display("%0d: double-bit injection armed", cycle);
    reg_write(REG_INJ_CMD, INJ_EXTR | INJ_DOUBLE);

    wait_records(FRAMES, 300_000, "errors");
    wait_cycles(50);
    check_sequence(0, 0, FRAMES, list);
    if (list.size() != FRAMES) return;

    check_decoded(list[CLEAN], frames[CLEAN], job, CLEAN, "clean codeword");
    check(list[CLEAN].flag(F_GOOD) && list[CLEAN].iters() == 1, "clean codeword: not good at iteration 1");

    begin
      logic [7:0] status[STATUS_BYTES];
      logic [7:0] decided[];
      int iters;
      bit crc;
      iters = list[DED].iters();
      crc = iters != 0 && apz_m_crc_ok(frames[DED].h, 2 * iters) != 0;
      check(list[DED].flag(F_ECC_DED) && !list[DED].flag(F_GOOD), $sformatf(
            "double-bit error: FLAGS 0x%03h without ECC_DED or with GOOD", list[DED].flags()));
      check(iters < LIMIT, $sformatf("double-bit error: ITERS %0d, not stopped", iters));
      check(!list[DED].flag(F_HAS_DATA) || iters != 0, "double-bit error: data without a completed pass");
      expected_status(job, DED, iters, crc, 0, 32'(1 << F_ECC_DED), list[DED].flag(F_HAS_DATA),
                      status);
      compare_status(list[DED], status, "double-bit error");
      if (list[DED].flag(F_HAS_DATA) && iters != 0) begin
        frames[DED].decisions(2 * iters, decided);
        check_eq(bytes_differing(list[DED].data, decided), 0,
                 "double-bit error: frame bytes differing from the model's decisions");
      end
      $display("double-bit error record: ITERS %0d, FLAGS 0x%03h", iters, list[DED].flags());
    end

    check_decoded(list[AFTER_DED], frames[AFTER_DED], job, AFTER_DED, "codeword after the error");
    check(list[AFTER_DED].flag(F_GOOD), "codeword after the double-bit error not good");
    check_decoded(list[OVERFLOW], frames[OVERFLOW], job, OVERFLOW, "overflow codeword");
    check(list[OVERFLOW].flag(F_OVERFLOW) && !list[OVERFLOW].flag(F_GOOD),
          "overflow codeword: OVERFLOW not set or GOOD");
    check_decoded(list[MARKER_BURST], frames[MARKER_BURST], job, MARKER_BURST,
                  "codeword behind the erased marker");
    check_decoded(list[ERASED], frames[ERASED], job, ERASED, "all-erased codeword");
    check(list[ERASED].iters() == LIMIT && !list[ERASED].flag(F_GOOD),
          "all-erased codeword: not run to the limit, or good");
    check_decoded(list[LAST], frames[LAST], job, LAST, "last codeword");

    reg_read(REG_CNT_EXT_DED, data);
    check(data != 0, "CNT_EXT_DED after the double-bit error");
    reg_check(REG_CNT_OVF_CW, 32'hFFFF_FFFF, 1, "CNT_OVF_CW");
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 0, "CNT_LOCK_LOSS with the marker burst");
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 1, "CNT_LOCK");
    reg_check(REG_IRQ_STATUS, 32'((1 << IRQ_ECC_DED) | (1 << IRQ_LOSS)), 32'(1 << IRQ_ECC_DED),
              "IRQ_STATUS ECC_DED set and LOSS clear");
    reg_check(REG_STATUS, 32'h3, SYNC_LOCK, "STATUS.SYNC at the end");
  endtask

  // clean input after a loss of lock, started at several offsets into a frame
  task automatic test_lock_time();
    localparam int unsigned OFFSETS = 4;
    localparam int unsigned SILENT = LOSS_COUNT + 1;
    int unsigned     offsets [OFFSETS] = '{0, 1, 31, 1906};
    top_frame        frames  [$];
    top_record       list    [$];
    job_t            job;
    int              expected_first[OFFSETS];
    int unsigned     count;
    longint unsigned worst_clean;
    longint unsigned worst_marker;
    longint unsigned start;
    int              period;
    u_watchdog.set_limit(600_000);
    period = frame_beats(MODE_M16);

    job = make_job(8'h71, 2, 1, 16, 40, 0);
    axi_random(100, 0, 0);
    u_slot_source.gap_percent = 0;
    setup_ring(8);
    push_job(job);
    reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_LOCK));
    reg_write(REG_CTRL, CTRL_ENABLE);
    fork
      ring_consumer();
    join_none
    start_consumer();
    for (int i = 0; i < 2; i++) begin
      frames.push_back(new_frame(seed * 100 + frames.size(), 0, 0));
      feed_frame(frames[$].h);
    end
    feed_on = 1'b1;
    worst_clean = 0;
    worst_marker = 0;
    for (int o = 0; o < OFFSETS; o++) begin
      int unsigned     item;
      longint unsigned clean_start;
      int unsigned     rises;
      for (int i = 0; i < SILENT; i++) feed_silence(period);
      item = feed_items_done + feed_q.size();
      for (int i = 0; i < 3; i++) begin
        frames.push_back(new_frame(seed * 100 + frames.size(), 0, 0));
        feed_frame(frames[$].h, (i == 0) ? offsets[o] : 0);
      end
      expected_first[o] = frames.size() - ((offsets[o] == 0) ? 3 : 2);

      // lock lost in the silence, interrupt cleared before the clean input
      while (feed_items_done < item - 1) @(posedge clk);
      wait_cycles(period / 2);
      reg_check(REG_STATUS, 32'h3, SYNC_SEARCH, $sformatf("offset %0d: STATUS.SYNC after the silence",
                                                          offsets[o]));
      reg_write(REG_IRQ_STATUS, 32'h1FFF);
      rises = irq_rises;
      while (feed_item_start.size() <= item) @(posedge clk);
      clean_start = feed_item_start[item];
      start = cycle;
      while (irq_rises == rises && cycle - start < 4 * period) @(posedge clk);
      check(irq_rises != rises, $sformatf("offset %0d: no lock on clean input", offsets[o]));
      sync_lock_bound($sformatf("M = 16 offset %0d", offsets[o]), period, clean_start,
                      clean_start + ((offsets[o] == 0) ? 0 : period - offsets[o]), worst_clean,
                      worst_marker);
    end
    feed_wait_empty(200_000);
    drain_records(200_000, count);
    consumer_stop();
    check_sequence(0, 0, count, list);
    for (int o = 0; o < OFFSETS; o++) begin
      bit found;
      found = 1'b0;
      foreach (list[i]) begin
        if (list[i].flag(F_HAS_DATA) && bytes_differing(list[i].data, frames[expected_first[o]].user) == 0) begin
          found = 1'b1;
          check_decoded(list[i], frames[expected_first[o]], job, list[i].seq(), $sformatf(
                        "offset %0d: first complete clean codeword", offsets[o]));
        end
      end
      check(found, $sformatf("offset %0d: first complete clean codeword not decoded", offsets[o]));
    end
    sync_lock_summary("at M = 16", period, worst_clean, worst_marker);
  endtask

  // continuous clean input, fixed 8 iterations
  task automatic test_throughput();
    localparam int unsigned FRAMES = 16;
    top_frame        frames[$];
    top_record       list  [$];
    job_t            job;
    int unsigned     count;
    longint unsigned input_end;
    int unsigned     steady;
    longint unsigned first_cycle;
    longint unsigned last_cycle;
    logic     [31:0] drops;
    real             per_codeword;
    u_watchdog.set_limit(600_000);

    job = make_job(8'h81, 8, 0, 16, 40, 0);
    for (int i = 0; i < FRAMES; i++) frames.push_back(new_frame(seed * 100 + i, 0, 0));
    axi_random(100, 0, 0);
    u_slot_source.gap_percent = 0;
    setup_ring(16);
    push_job(job);
    reg_write(REG_CTRL, CTRL_ENABLE);
    fork
      ring_consumer();
    join_none
    start_consumer();
    foreach (frames[i]) feed_frame(frames[i].h);
    feed_on = 1'b1;
    feed_wait_empty(400_000);
    input_end = cycle;
    drain_records(300_000, count);
    consumer_stop();
    check_sequence(0, 0, count, list);
    check_by_content(list, frames, job, 0);
    reg_read(REG_CNT_DROP_CW, drops);
    check_eq(count + drops, FRAMES, "records and dropped codewords against the frames sent");

    // records completed while input still arrived, after the first
    steady = 0;
    first_cycle = 0;
    last_cycle = 0;
    foreach (list[i]) begin
      if (i == 0 || list[i].cycle > input_end) continue;
      if (steady == 0) first_cycle = list[i].cycle;
      last_cycle = list[i].cycle;
      steady++;
    end
    check(steady >= 3, $sformatf("only %0d records during continuous input", steady));
    if (steady >= 3) begin
      per_codeword = real'(last_cycle - first_cycle) / (steady - 1);
      $display("MEASURED throughput: %0.0f cycles per codeword over %0d codewords (target %0d)",
               per_codeword, steady - 1, CYCLES_PER_CODEWORD_TARGET);
      check(per_codeword <= CYCLES_PER_CODEWORD_TARGET, $sformatf(
            "%0.0f cycles per codeword, above the target", per_codeword));
    end
  endtask

  // a codeword stopped in mid-pass: its flag, the decisions of its last completed pass, no GOOD
  function automatic void check_stopped(input top_record rec, input top_frame frame,
                                        input job_t job, input int unsigned seq,
                                        input int unsigned flag_bit, input string what);
    logic [7:0] status[STATUS_BYTES];
    logic [7:0] decided[];
    int         iters;
    bit         crc;
    if (!frame.decoded) frame.decode(job);
    iters = rec.iters();
    crc = iters != 0 && apz_m_crc_ok(frame.h, 2 * iters) != 0;
    $display("%s: ITERS %0d, FLAGS 0x%03h, model iterations %0d", what, iters, rec.flags(),
             frame.iters);
    check(rec.flag(flag_bit) && !rec.flag(F_GOOD), $sformatf(
          "%s: FLAGS 0x%03h without bit %0d or with GOOD", what, rec.flags(), flag_bit));
    check(iters < frame.iters, $sformatf("%s: ITERS %0d, the model needs %0d, so not stopped",
                                         what, iters, frame.iters));
    check(!rec.flag(F_HAS_DATA) || iters != 0, $sformatf(
          "%s: frame bytes without a completed pass", what));
    expected_status(job, seq, iters, crc, frame.ovf, 32'(1 << flag_bit), rec.flag(F_HAS_DATA),
                    status);
    compare_status(rec, status, what);
    if (rec.flag(F_HAS_DATA) && iters != 0) begin
      frame.decisions(2 * iters, decided);
      check_eq(bytes_differing(rec.data, decided), 0, $sformatf(
               "%s: frame bytes differing from the model's decisions of pass %0d", what, iters));
    end
  endfunction

  // watchdog, abort and a double-bit error, each stopping a weak codeword in mid-pass while
  // the next codewords keep arriving
  task automatic test_cancel();
    localparam logic [11:0] REG_WDOG_CYCLES = 12'h044;
    localparam logic [11:0] REG_CNT_WDOG = 12'h12C;
    localparam logic [31:0] CMD_ABORT = 32'h4;
    localparam int unsigned F_WATCHDOG = 5;
    localparam int unsigned F_ABORTED = 6;
    localparam int KS = 1200;
    localparam int KB = 10;
    localparam int KS_WEAK = 500;
    localparam int LIMIT = 16;
    localparam int STOP_AFTER = 1_500;
    // frame roles: the watchdog run, then the abort and the double-bit error at M = 16 only
    localparam int WDOG = 0;
    localparam int ABORTED = 5;
    localparam int ABORTED_FILLING = 6;
    localparam int FIRST_OF_NEXT_JOB = 7;
    localparam int DED = 9;
    localparam int FRAMES_SHORT = 3;
    localparam int FRAMES_LONG = 12;
    top_frame    frames[$];
    top_record   list  [$];
    job_t        job;
    job_t        next_job;
    int          mode;
    int          frames_total;
    int          period;
    int unsigned wdog_cycles;
    logic [31:0] data;
    mode = MODE_M16;
    void'($value$plusargs("mode=%d", mode));
    frames_total = (mode == MODE_M16) ? FRAMES_LONG : FRAMES_SHORT;
    period = frame_beats(mode);
    // fires three to five passes into the weak codeword, well after a clean one completes
    wdog_cycles = (mode == MODE_M16) ? 10_000 : 40_000;
    u_watchdog.set_limit(longint'(frames_total + 6) * period * 2 + 100_000);

    job = make_job(8'hA1, LIMIT, 1, apz_m_nominal_scale(KS, KB), apz_m_nominal_erase(KS), 0,
                   mode);
    next_job = make_job(8'hA2, LIMIT, 1, job.scale, job.erase, 0, mode);
    for (int i = 0; i < frames_total; i++) begin
      bit stopped;
      stopped = i == WDOG || i == ABORTED || i == DED;
      if (stopped && mode == MODE_M16) begin
        frames.push_back(new_frame(seed * 100 + i, KS_WEAK, KB, mode));
        clean_marker(frames[i].h);
      end else begin
        frames.push_back(new_frame(seed * 100 + i, 0, 0, mode));
        if (stopped)
          erase_beats(frames[i].h, frames[i].shape.marker_beats, frames[i].shape.frame_beats - 1);
      end
      frames[i].decode((i < FIRST_OF_NEXT_JOB) ? job : next_job);
      $display("frame %0d: model iterations %0d, crc %0b", i, frames[i].iters, frames[i].crc);
      if (stopped) check(frames[i].iters == LIMIT && !frames[i].crc, $sformatf(
            "input: weak frame %0d passes before the limit", i));
      else check(frames[i].iters == 1 && frames[i].crc, $sformatf(
            "input: clean frame %0d not passing at iteration 1", i));
    end

    axi_random(90, 5, 10);
    u_slot_source.gap_percent = 0;
    setup_ring(16);
    set_sync(mode);
    reg_write(REG_WDOG_CYCLES, wdog_cycles);
    push_job(job);
    if (mode == MODE_M16) push_job(next_job);
    reg_write(REG_IRQ_STATUS, 32'h1FFF);
    reg_write(REG_CTRL, CTRL_ENABLE);
    fork
      ring_consumer();
    join_none
    start_consumer();
    foreach (frames[i]) feed_frame(frames[i].h);
    feed_on = 1'b1;

    // watchdog, then off before the next weak codeword is bound
    wait_records(WDOG + 1, 20 * period + wdog_cycles, "watchdog record");
    reg_write(REG_WDOG_CYCLES, 0);
    $display("%0d: watchdog record seen, watchdog off", cycle);

    if (mode == MODE_M16) begin
      while (feed_items_done < ABORTED + 1) @(posedge clk);
      check(records_valid() == ABORTED, $sformatf(
            "%0d records when the codeword to abort was received, expected %0d", records_valid(),
            ABORTED));
      wait_cycles(STOP_AFTER);
      $display("%0d: abort of job 0x%02h", cycle, job.id);
      reg_write(REG_JOB_CMD, CMD_ABORT | 32'(job.id) << 8);

      while (feed_items_done < DED + 1) @(posedge clk);
      wait_cycles(STOP_AFTER);
      $display("%0d: double-bit injection armed", cycle);
      reg_write(REG_INJ_CMD, INJ_EXTR | INJ_DOUBLE);
    end

    wait_records(frames_total, 40 * period + 200_000, "cancel");
    consumer_stop();
    wait_cycles(50);
    check_sequence(0, 0, frames_total, list);
    if (list.size() != frames_total) return;

    check_stopped(list[WDOG], frames[WDOG], job, WDOG, F_WATCHDOG, "watchdog");
    if (mode == MODE_M16) begin
      logic [7:0] status[STATUS_BYTES];
      check_stopped(list[ABORTED], frames[ABORTED], job, ABORTED, F_ABORTED, "aborted in mid-pass");
      expected_status(job, ABORTED_FILLING, 0, 1'b0, 0, 32'(1 << F_ABORTED), 1'b0, status);
      compare_status(list[ABORTED_FILLING], status, "aborted while filling");
      check_stopped(list[DED], frames[DED], next_job, DED, F_ECC_DED, "double-bit error");
    end
    foreach (list[i]) begin
      if (i == WDOG || i == ABORTED || i == ABORTED_FILLING || i == DED) continue;
      check_decoded(list[i], frames[i], (i < FIRST_OF_NEXT_JOB) ? job : next_job, i, $sformatf(
                    "seq %0d", i));
      check(list[i].flag(F_GOOD), $sformatf("seq %0d: clean codeword not good", i));
    end

    reg_check(REG_CNT_WDOG, 32'hFFFF_FFFF, 1, "CNT_WDOG");
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, "CNT_DROP_CW");
    reg_check(REG_CNT_RECORDS, 32'hFFFF_FFFF, frames_total, "CNT_RECORDS");
    if (mode == MODE_M16) begin
      reg_read(REG_CNT_EXT_DED, data);
      check(data != 0, "CNT_EXT_DED after the double-bit error");
      reg_check(REG_JOB_STATUS, 32'h07FF_FF03, {5'd0, 1'b1, 2'd2, job.id, next_job.id, 8'd1},
                "JOB_STATUS after the abort");
      reg_check(REG_IRQ_STATUS, 32'((1 << IRQ_JOB_END) | (1 << IRQ_ECC_DED)),
                32'((1 << IRQ_JOB_END) | (1 << IRQ_ECC_DED)), "IRQ_STATUS JOB_END and ECC_DED");
    end
    free_frames(frames);
  endtask

  // waits for the address of a status burst, then returns the number of the next burst
  task automatic next_record_burst(output int unsigned burst_no);
    int unsigned seen;
    seen = u_memory.bursts.size();
    forever begin
      @(posedge clk);
      if (u_memory.bursts.size() > seen &&
          u_memory.bursts[$].addr[10:0] == 11'(STATUS_OFFSET)) break;
      seen = u_memory.bursts.size();
    end
    burst_no = u_memory.bursts.size();
  endtask

  // an error response on a frame burst halts the DMA until a soft reset
  task automatic test_axi_err();
    localparam logic [11:0] REG_CNT_AXI_ERR = 12'h13C;
    localparam int unsigned IRQ_AXI_ERR = 8;
    localparam logic [31:0] STATUS_HALTED = 32'h20;
    localparam int unsigned FRAMES = 6;
    localparam int unsigned AFTER = 4;
    localparam int unsigned QUIET = 20_000;
    top_frame        frames[$];
    top_record       list  [$];
    job_t            job;
    job_t            next_job;
    int unsigned     burst_no;
    int unsigned     count;
    int unsigned     halted_records;
    int unsigned     lost_upto;
    int unsigned     lost;
    longint unsigned release_cycle;
    u_watchdog.set_limit(600_000);

    job = make_job(8'hB1, 4, 1, 16, 40, 0);
    next_job = make_job(8'hB2, 4, 1, 16, 40, 0);
    for (int i = 0; i < FRAMES + AFTER; i++) frames.push_back(new_frame(seed * 100 + i, 0, 0));
    axi_random(80, 5, 20);
    u_slot_source.gap_percent = 0;
    setup_ring(8);
    push_job(job);
    reg_write(REG_IRQ_STATUS, 32'h1FFF);
    reg_write(REG_CTRL, CTRL_ENABLE);
    fork
      ring_consumer();
    join_none
    start_consumer();
    for (int i = 0; i < FRAMES; i++) feed_frame(frames[i].h);
    feed_on = 1'b1;

    // an error on the second frame burst of the third record
    wait_records(1, 100_000, "before the error");
    next_record_burst(burst_no);
    burst_no++;
    u_memory.inject_error(burst_no);
    while (u_memory.bursts.size() <= burst_no || u_memory.bursts[burst_no].b_cycle == u_memory.NEVER)
      @(posedge clk);
    check(u_memory.bursts[burst_no].addr[10:0] != 11'(STATUS_OFFSET), "error response on a status burst");
    $display("%0d: error response on the burst at 0x%0h", cycle, u_memory.bursts[burst_no].addr);
    reg_wait(REG_STATUS, STATUS_HALTED, STATUS_HALTED, 2_000, "STATUS.HALTED");
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_AXI_ERR), 32'(1 << IRQ_AXI_ERR), "IRQ_STATUS.AXI_ERR");
    reg_check(REG_CNT_AXI_ERR, 32'hFFFF_FFFF, 1, "CNT_AXI_ERR");
    halted_records = records_valid();
    wait_cycles(QUIET);
    check_eq(records_valid(), halted_records, "records written while halted");
    reg_check(REG_STATUS, STATUS_HALTED, STATUS_HALTED, "STATUS.HALTED before the soft reset");
    reg_check(REG_CNT_AXI_ERR, 32'hFFFF_FFFF, 1, "CNT_AXI_ERR before the soft reset");

    soft_reset(next_job, job.id, frames, FRAMES, AFTER, 0, release_cycle, lost_upto);
    reg_check(REG_STATUS, STATUS_HALTED, 0, "STATUS.HALTED after the soft reset");
    feed_wait_empty(200_000);
    drain_records(200_000, count);
    consumer_stop();

    check_sequence(0, 0, count, list);
    lost = 0;
    foreach (list[i]) begin
      if (list[i].flag(F_LOST_RESET)) begin
        lost++;
        check(list[i].seq() >= halted_records && list[i].seq() < lost_upto, $sformatf(
              "lost record seq %0d outside %0d .. LOST_UPTO %0d", list[i].seq(), halted_records,
              lost_upto));
      end else if (list[i].seq() < halted_records) begin
        check_decoded(list[i], frames[i], job, i, $sformatf("seq %0d before the error", i));
      end
    end
    check_eq(lost, lost_upto - halted_records, "lost-to-reset records, the failed frame's included");
    check(lost != 0, "no lost-to-reset record");
    begin
      int unsigned after;
      after = 0;
      foreach (list[i]) if (list[i].seq() >= lost_upto) after++;
      check_eq(after, AFTER, "records of the frames sent after the soft reset");
      foreach (list[i]) begin
        int f;
        if (list[i].seq() < lost_upto) continue;
        f = match_frame(list[i], frames, FRAMES);
        check(f >= 0, $sformatf("seq %0d: not a frame sent after the soft reset", list[i].seq()));
        if (f >= 0)
          check_decoded(list[i], frames[f], next_job, list[i].seq(), $sformatf(
                        "seq %0d after the soft reset", list[i].seq()));
      end
    end
    reg_check(REG_CNT_AXI_ERR, 32'hFFFF_FFFF, 1, "CNT_AXI_ERR at the end");
    free_frames(frames);
  endtask

  // hard reset in mid-traffic, with the feed restarted and the ring and job set up again
  task automatic hard_reset_restart(input job_t job, ref top_frame frames[$], input int first,
                                    input int count);
    @(negedge clk);
    rst_n = 1'b0;
    hard_epoch++;
    first_burst = u_memory.bursts.size();
    wait_cycles(2);
    feed_on = 1'b0;
    feed_q.delete();
    feed_beat = -1;
    u_slot_source.clear();
    wait_cycles(8);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    setup_ring(ring_entries);
    push_job(job);
    reg_write(REG_CTRL, CTRL_ENABLE);
    for (int i = first; i < first + count; i++) feed_frame(frames[i].h);
    feed_on = 1'b1;
  endtask

  // a write response that never arrives: the timeout at its cycle, a halt that outlasts the
  // soft reset, and the hard reset
  task automatic test_bresp_timeout();
    localparam logic [11:0] REG_BRESP_TIMEOUT = 12'h048;
    localparam logic [11:0] REG_CNT_BRESP_TIMEOUT = 12'h140;
    localparam int unsigned IRQ_TIMEOUT = 9;
    localparam logic [31:0] STATUS_HALTED = 32'h20;
    localparam int unsigned TIMEOUT = 300;
    localparam int unsigned FRAMES = 8;
    localparam int unsigned AFTER = 2;
    localparam int unsigned QUIET = 10_000;
    top_frame        frames[$];
    top_record       list  [$];
    job_t            job;
    int unsigned     burst_no;
    int unsigned     count;
    int unsigned     halted_records;
    longint unsigned offset;
    longint unsigned last_w;
    longint unsigned raised;
    logic     [31:0] data;
    int unsigned     reads;
    u_watchdog.set_limit(400_000);

    job = make_job(8'hC1, 4, 1, 16, 40, 0);
    for (int i = 0; i < FRAMES + AFTER; i++) frames.push_back(new_frame(seed * 100 + i, 0, 0));

    // every response on the last cycle that is still in time
    axi_random(100, TIMEOUT - 1, 0);
    u_slot_source.gap_percent = 0;
    setup_ring(16);
    reg_write(REG_BRESP_TIMEOUT, TIMEOUT);
    push_job(job);
    reg_write(REG_IRQ_STATUS, 32'h1FFF);
    reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_TIMEOUT));
    reg_write(REG_CTRL, CTRL_ENABLE);
    fork
      ring_consumer();
    join_none
    start_consumer();
    for (int i = 0; i < FRAMES; i++) feed_frame(frames[i].h);
    feed_on = 1'b1;
    @(negedge clk);
    offset = cycle - u_memory.cycle;

    wait_records(2, 100_000, "responses in time");
    reg_check(REG_CNT_BRESP_TIMEOUT, 32'hFFFF_FFFF, 0, "CNT_BRESP_TIMEOUT with responses in time");
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_TIMEOUT), 0, "IRQ_STATUS.TIMEOUT with responses in time");
    check(!irq, "o_irq with responses in time");

    // the second frame burst of the next record keeps its response
    next_record_burst(burst_no);
    burst_no++;
    u_memory.drop_response(burst_no);
    while (u_memory.bursts.size() <= burst_no || u_memory.bursts[burst_no].last_w_cycle == u_memory.NEVER)
      @(posedge clk);
    last_w = u_memory.bursts[burst_no].last_w_cycle + offset;
    raised = last_w + TIMEOUT + 1;
    $display("%0d: last beat of the burst without a response taken in cycle %0d", cycle, last_w);

    // reads of the counter and the status on either side of the cycle of the timeout
    while (cycle + 8 < raised) @(posedge clk);
    apb_log.delete();
    apb_log_on = 1'b1;
    for (int i = 0; i < 8; i++) begin
      reg_read(REG_CNT_BRESP_TIMEOUT, data);
      reg_read(REG_IRQ_STATUS, data);
    end
    apb_log_on = 1'b0;
    reads = 0;
    foreach (apb_log[i]) begin
      longint unsigned setup;
      logic [31:0] expected;
      setup = apb_log[i].cycle - 1;
      if (apb_log[i].write) continue;
      if (apb_log[i].addr == REG_CNT_BRESP_TIMEOUT) expected = (setup > raised) ? 1 : 0;
      else expected = (setup > raised) ? 32'(1 << IRQ_TIMEOUT) : 0;
      if (apb_log[i].addr == REG_IRQ_STATUS) apb_log[i].data &= 32'(1 << IRQ_TIMEOUT);
      check_eq(apb_log[i].data, expected, $sformatf(
               "read of 0x%03h with its setup phase %0d cycles after the last beat",
               apb_log[i].addr, setup - last_w));
      reads++;
    end
    check(reads == 16 && apb_log[0].cycle - 1 <= raised && apb_log[$].cycle - 1 > raised + 1,
          "reads do not span the cycle of the timeout");
    check_eq(irq_rise_cycle, raised + 2, "o_irq rise against the cycle of the timeout");
    reg_wait(REG_STATUS, STATUS_HALTED, STATUS_HALTED, 100, "STATUS.HALTED");
    halted_records = records_valid();
    wait_cycles(QUIET);
    check_eq(records_valid(), halted_records, "records written after the timeout");
    reg_check(REG_CNT_BRESP_TIMEOUT, 32'hFFFF_FFFF, 1, "CNT_BRESP_TIMEOUT counted once");

    // the soft reset keeps the halt
    consumer_stop();
    feed_stop();
    reg_write(REG_CTRL, CTRL_ENABLE | CTRL_SOFT_RESET);
    reg_wait(REG_CTRL, CTRL_SOFT_RESET, 0, 20_000, "CTRL.SOFT_RESET cleared");
    reg_check(REG_STATUS, STATUS_HALTED, STATUS_HALTED, "STATUS.HALTED after the soft reset");
    wait_cycles(QUIET);
    check_eq(records_valid(), halted_records, "records written after the soft reset");

    // the hard reset clears it
    u_memory.resp_delay = 0;
    ring_rd = 0;
    hard_reset_restart(job, frames, FRAMES, AFTER);
    start_consumer();
    reg_check(REG_STATUS, STATUS_HALTED, 0, "STATUS.HALTED after the hard reset");
    reg_check(REG_CNT_BRESP_TIMEOUT, 32'hFFFF_FFFF, 0, "CNT_BRESP_TIMEOUT after the hard reset");
    wait_records(AFTER, 100_000, "after the hard reset");
    consumer_stop();
    wait_cycles(50);
    check_sequence(1, 0, AFTER, list);
    foreach (list[i])
      check_decoded(list[i], frames[FRAMES+i], job, i, $sformatf("after the hard reset: seq %0d", i));
    free_frames(frames);
  endtask

  // a ring of two entries read slowly: the DMA waits at a full ring and resumes in order
  task automatic test_ring_full();
    localparam int unsigned FRAMES = 8;
    localparam int unsigned ENTRIES = 2;
    localparam int unsigned HOLD = 6_000;
    top_frame        frames[$];
    top_record       list  [$];
    job_t            job;
    int unsigned     count;
    int unsigned     bursts_at_full;
    int unsigned     stalls;
    int unsigned     wr;
    logic     [31:0] data;
    logic     [31:0] next_seq;
    logic     [31:0] drops;
    longint unsigned advance_cycle;
    longint unsigned worst;
    u_watchdog.set_limit(600_000);

    job = make_job(8'hD1, 4, 1, 16, 40, 0);
    for (int i = 0; i < FRAMES; i++) frames.push_back(new_frame(seed * 100 + i, 0, 0));
    axi_random(100, 2, 4);
    u_slot_source.gap_percent = 0;
    setup_ring(ENTRIES);
    push_job(job);
    reg_write(REG_CTRL, CTRL_ENABLE);
    foreach (frames[i]) feed_frame(frames[i].h);
    feed_on = 1'b1;

    // software frees one entry each time the ring has sat full for a while
    stalls = 0;
    worst = 0;
    wr = 0;
    forever begin
      longint unsigned start;
      start = cycle;
      while (records_valid() == stalls && cycle - start < 200_000) @(posedge clk);
      if (records_valid() == stalls) break;
      wait_cycles(20);
      wr = (wr + 1) % ENTRIES;
      check_eq(records_valid(), stalls + 1, "records written into a full ring");
      reg_check(REG_RING_WR_IDX, 32'hFFFF_FFFF, wr, "RING_WR_IDX after a record");
      bursts_at_full = u_memory.bursts.size();
      wait_cycles(HOLD);
      check_eq(u_memory.bursts.size(), bursts_at_full, $sformatf(
               "bursts issued while the ring was full (entry %0d)", wr));
      check_eq(records_valid(), stalls + 1, "records while the ring was full");
      reg_check(REG_RING_WR_IDX, 32'hFFFF_FFFF, wr, "RING_WR_IDX while the ring was full");
      stalls++;
      reg_write(REG_RING_RD_IDX, wr);
      advance_cycle = cycle;
      ring_rd = wr;
      start = cycle;
      while (u_memory.bursts.size() == bursts_at_full && cycle - start < 2_000) @(posedge clk);
      if (u_memory.bursts.size() != bursts_at_full) begin
        check_eq((u_memory.bursts[bursts_at_full].addr - RING_BASE) / ENTRY_BYTES, wr,
                 "entry of the first burst after the advance");
        if (cycle - advance_cycle > worst) worst = cycle - advance_cycle;
      end
      reg_read(REG_NEXT_SEQ, next_seq);
      if (feed_q.size() == 0 && u_slot_source.pending() == 0 && next_seq[15:0] == stalls &&
          u_memory.bursts.size() == bursts_at_full)
        break;
    end
    $display("%0d records through a ring of %0d entries, first address at most %0d cycles after the advance",
             records_valid(), ENTRIES, worst);
    reg_read(REG_NEXT_SEQ, next_seq);
    reg_check(REG_OLDEST_SEQ, 32'hFFFF, next_seq[15:0], "OLDEST_SEQ after the last record");
    count = records_valid();
    check_eq(count, next_seq[15:0], "records against NEXT_SEQ");
    check(stalls >= 3, "the ring filled fewer than three times");
    check_sequence(0, 0, count, list);
    check_by_content(list, frames, job, 0);
    reg_read(REG_CNT_DROP_CW, drops);
    check_eq(count + drops, FRAMES, "records and dropped codewords against the frames sent");
    reg_check(REG_CNT_RECORDS, 32'hFFFF_FFFF, count, "CNT_RECORDS");
    free_frames(frames);
  endtask

  // access-phase cycle of the last logged APB access to an address
  function automatic longint unsigned logged_access(input logic [11:0] addr);
    for (int i = apb_log.size() - 1; i >= 0; i--) if (apb_log[i].addr == addr) return apb_log[i].cycle;
    return 0;
  endfunction

  // a status response held on the B channel until the test releases it
  task automatic hold_next_status(output int unsigned burst_no);
    next_record_burst(burst_no);
    u_memory.b_stall = 1'b1;
    burst_no--;
    while (u_memory.bursts[burst_no].last_w_cycle == u_memory.NEVER) @(posedge clk);
    wait_cycles(u_memory.resp_delay + 4);
  endtask

  // releases the held response after release_wait cycles and writes addr after write_wait
  // cycles, both counted from one clock edge
  task automatic release_and_write(input int unsigned release_wait, input int unsigned write_wait,
                                   input logic [11:0] addr, input logic [31:0] value);
    fork
      begin
        wait_cycles(release_wait);
        u_memory.b_stall = 1'b0;
      end
      begin
        wait_cycles(write_wait);
        reg_write(addr, value);
      end
    join
    wait_cycles(8);
  endtask

  // interrupt and counter writes meeting their own events, and o_irq timing
  task automatic test_irq();
    localparam int unsigned FRAMES = 9;
    localparam int unsigned LEAD = 20;
    top_frame        frames[$];
    top_record       list  [$];
    job_t            job;
    int unsigned     burst_no;
    longint unsigned start;
    longint unsigned write_latency;
    longint unsigned release_latency;
    longint unsigned event_latency;
    longint unsigned event_cycle;
    longint unsigned access;
    logic     [31:0] data;
    u_watchdog.set_limit(400_000);

    job = make_job(8'hE1, 4, 1, 16, 40, 0);
    for (int i = 0; i < FRAMES; i++) frames.push_back(new_frame(seed * 100 + i, 0, 0));
    axi_random(100, 10, 0);
    u_slot_source.gap_percent = 0;
    setup_ring(16);
    push_job(job);
    reg_write(REG_IRQ_STATUS, 32'h1FFF);
    reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_RECORD));
    reg_write(REG_CTRL, CTRL_ENABLE);
    fork
      ring_consumer();
    join_none
    start_consumer();
    foreach (frames[i]) feed_frame(frames[i].h);
    feed_on = 1'b1;
    apb_log_on = 1'b1;

    // latencies: the driver's call to its access phase, a release to the response, and the
    // response to the RECORD event, which o_irq shows two cycles later
    hold_next_status(burst_no);
    consumer_stop();
    @(posedge clk);
    start = cycle;
    reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_RECORD));
    write_latency = logged_access(REG_IRQ_STATUS) - start;
    check(!irq, "o_irq high with IRQ_STATUS cleared");
    @(posedge clk);
    start = cycle;
    release_and_write(LEAD, 2 * LEAD, REG_IRQ_ENABLE, 32'(1 << IRQ_RECORD));
    release_latency = status_response_cycle - start;
    check(irq_rise_cycle > status_response_cycle, "o_irq did not rise after the status response");
    event_latency = irq_rise_cycle - 2 - status_response_cycle;
    $display("APB access %0d cycles after the call, response %0d cycles after the release, RECORD event %0d cycles after the response",
             write_latency, release_latency - LEAD, event_latency);
    start_consumer();

    // W1C write one cycle before, in and one cycle after the cycle of the event
    for (int d = -1; d <= 1; d++) begin
      int unsigned wait_write;
      hold_next_status(burst_no);
      consumer_stop();
      reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_RECORD));
      @(posedge clk);
      start = cycle;
      wait_write = int'(release_latency + event_latency - write_latency) + d;
      release_and_write(LEAD, wait_write, REG_IRQ_STATUS, 32'(1 << IRQ_RECORD));
      event_cycle = status_response_cycle + event_latency;
      access = logged_access(REG_IRQ_STATUS);
      check_eq(longint'(access) - longint'(event_cycle), d, $sformatf(
               "W1C write %0d: access phase against the event", d));
      check_eq(irq_rise_cycle, event_cycle + 2, $sformatf("W1C write %0d: o_irq rise", d));
      reg_read(REG_IRQ_STATUS, data);
      check_eq(data[IRQ_RECORD], d <= 0, $sformatf(
               "W1C write %0d cycles from the event: IRQ_STATUS.RECORD", d));
      check_eq(irq, d <= 0, $sformatf("W1C write %0d cycles from the event: o_irq", d));
      if (d > 0) check_eq(irq_fall_cycle, access + 2, "o_irq fall after the W1C write");
      start_consumer();
    end

    // counter clear one cycle before, in and one cycle after the cycle of the event
    for (int d = -1; d <= 1; d++) begin
      int unsigned wait_write;
      hold_next_status(burst_no);
      consumer_stop();
      @(posedge clk);
      start = cycle;
      wait_write = int'(release_latency + event_latency - write_latency) + d;
      release_and_write(LEAD, wait_write, REG_CNT_RECORDS, 32'h0);
      event_cycle = status_response_cycle + event_latency;
      access = logged_access(REG_CNT_RECORDS);
      check_eq(longint'(access) - longint'(event_cycle), d, $sformatf(
               "counter clear %0d: access phase against the event", d));
      reg_check(REG_CNT_RECORDS, 32'hFFFF_FFFF, (d <= 0) ? 1 : 0, $sformatf(
                "CNT_RECORDS cleared %0d cycles from the event", d));
      start_consumer();
    end

    // o_irq one cycle after IRQ_ENABLE and IRQ_STATUS change, with responses held
    consumer_stop();
    u_memory.b_stall = 1'b1;
    wait_cycles(100);
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_RECORD), 32'(1 << IRQ_RECORD), "IRQ_STATUS.RECORD set");
    reg_write(REG_IRQ_ENABLE, 32'h0);
    wait_cycles(4);
    check_eq(irq_fall_cycle, logged_access(REG_IRQ_ENABLE) + 2, "o_irq fall after IRQ_ENABLE cleared");
    reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_RECORD));
    wait_cycles(4);
    check_eq(irq_rise_cycle, logged_access(REG_IRQ_ENABLE) + 2, "o_irq rise after IRQ_ENABLE set");
    reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_RECORD));
    wait_cycles(4);
    check_eq(irq_fall_cycle, logged_access(REG_IRQ_STATUS) + 2, "o_irq fall after the W1C write");
    apb_log_on = 1'b0;
    check(!irq, "o_irq high after the status was cleared");
    feed_stop();
    u_memory.b_stall = 1'b0;
  endtask

  // loopback with the write channel held: the encoder waits between codewords and the decoder
  // drops nothing
  task automatic test_loopback_stall();
    localparam int unsigned FRAMES = 10;
    localparam int unsigned STALL = 40_000;
    top_frame    frames[$];
    top_record   list  [$];
    job_t        job;
    u_watchdog.set_limit(600_000);

    job = make_job(8'h5B, 8, 1, 16, 40, FRAMES);
    for (int i = 0; i < FRAMES; i++) begin
      frames.push_back(new_frame(seed * 1000 + i, 0, 0));
      frames[i].decode(job);
    end
    axi_random(100, 0, 0);
    u_data_source.gap_percent = 0;
    setup_ring(16);
    set_sync(MODE_M16);
    set_encoder(MODE_M16, RATE_12);
    set_ctrl(1'b1, 1'b1);
    push_job(job);
    fork
      ring_consumer();
    join_none
    start_consumer();
    foreach (frames[i]) send_user_frame(frames[i]);

    wait_records(1, 100_000, "before the stall");
    $display("%0d: write data stalled for %0d cycles", cycle, STALL);
    u_memory.stall_w(STALL);
    // unheld, the encoder would have taken every frame by the end of the stall
    wait_cycles(STALL - 100);
    check(u_data_source.pending() != 0, "user frames all taken while the decoder was stalled");
    wait_cycles(100);
    wait_records(FRAMES, 200_000, "loopback after the stall");
    consumer_stop();
    wait_cycles(50);
    check_sequence(0, 0, FRAMES, list);
    foreach (list[i]) begin
      check_decoded(list[i], frames[i], job, i, $sformatf("loopback seq %0d", i));
      check(list[i].flag(F_GOOD), $sformatf("loopback seq %0d: clean codeword not good", i));
    end
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, "CNT_DROP_CW");
    reg_check(REG_CNT_DROP_BEAT, 32'hFFFF_FFFF, 0, "CNT_DROP_BEAT");
    reg_check(REG_CNT_ENC_FRAMES, 32'hFFFF_FFFF, FRAMES, "CNT_ENC_FRAMES");
    reg_check(REG_CNT_RECORDS, 32'hFFFF_FFFF, FRAMES, "CNT_RECORDS");
    free_frames(frames);
  endtask
