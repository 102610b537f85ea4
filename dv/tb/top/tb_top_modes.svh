  // signal and background in photons a slot, times 1000
  function automatic int ks_working(input int rate);
    return (rate == RATE_23) ? 2500 : 1400;
  endfunction

  // below the threshold, so that the decode runs to the limit
  function automatic int ks_weak(input int rate);
    return (rate == RATE_23) ? 1400 : 900;
  endfunction

  // low enough at M = 64 and 128 that most codewords keep every symbol within NZ_MAX
  function automatic int kb_of(input int mode);
    return (mode >= MODE_M64) ? 1 : 5;
  endfunction

  // a noisy frame that the model decodes with a passing CRC after more than one iteration, or
  // that fails at the iteration limit, from the first of a few seeds that gives it
  function automatic top_frame pick_frame(input job_t job, input int frame_seed, input bit failing,
                                          input string what);
    localparam int TRIES = 6;
    top_frame frame;
    int       ks;
    for (int t = 0; t < TRIES; t++) begin
      // narrow builds (LLR_W 5) need a stronger signal, so each try raises it by a quarter
      ks = failing ? ks_weak(job.rate) : ks_working(job.rate) * (4 + t) / 4;
      frame = new_frame(frame_seed + 17 * t, ks, kb_of(job.mode), job.mode, job.rate);
      clean_marker(frame.h);
      frame.decode(job);
      if (failing ? (frame.iters == job.limit && !frame.crc) : (frame.crc && frame.iters > 1)) begin
        $display("%s %s frame at Ks %0d milli", mode_name(job.mode, job.rate), what, ks);
        return frame;
      end
      if (t < TRIES - 1) apz_m_free(frame.h);
    end
    fail($sformatf("input: no %s frame at %s, Ks up to %0d milli", what, mode_name(job.mode,
                                                                                   job.rate), ks));
    return frame;
  endfunction

  function automatic void show_frame(input string what, input top_frame frame);
    $display("%s %s: model iterations %0d, crc %0b, overflowed symbols %0d", mode_name(
             frame.mode, frame.rate), what, frame.iters, frame.crc, frame.ovf);
  endfunction

  // every record of the run against its frame and job, and the counters
  task automatic check_mode_records(ref top_frame frames[$], ref job_t jobs[$], input string what);
    top_record   list[$];
    int unsigned good;
    int unsigned overflowed;
    wait_cycles(50);
    check_sequence(0, 0, frames.size(), list);
    good = 0;
    overflowed = 0;
    foreach (frames[i]) begin
      if (frames[i].crc && frames[i].ovf == 0) good++;
      if (frames[i].ovf != 0) overflowed++;
      if (i < list.size())
        check_decoded(list[i], frames[i], jobs[i], i, $sformatf("%s seq %0d, %s", what, i,
                      mode_name(frames[i].mode, frames[i].rate)));
    end
    reg_check(REG_CNT_RECORDS, 32'hFFFF_FFFF, frames.size(), $sformatf("%s: CNT_RECORDS", what));
    reg_check(REG_CNT_GOOD, 32'hFFFF_FFFF, good, $sformatf("%s: CNT_GOOD", what));
    reg_check(REG_CNT_FAILED, 32'hFFFF_FFFF, frames.size() - good, $sformatf("%s: CNT_FAILED",
                                                                              what));
    reg_check(REG_CNT_OVF_CW, 32'hFFFF_FFFF, overflowed, $sformatf("%s: CNT_OVF_CW", what));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, $sformatf("%s: CNT_DROP_CW", what));
    reg_check(REG_NEXT_SEQ, 32'hFFFF, frames.size(), $sformatf("%s: NEXT_SEQ", what));
    reg_check(REG_OLDEST_SEQ, 32'hFFFF, frames.size(), $sformatf("%s: OLDEST_SEQ", what));
  endtask

  // one job a rate with a clean codeword, one that needs iterations and one that runs to the
  // limit, on the slot input with gaps
  task automatic modes_slot(input int mode, input int rates[$]);
    localparam int LIMIT = 6;
    top_frame        frames[$];
    job_t            jobs  [$];
    job_t            job;
    int              period;
    longint unsigned start;
    int unsigned     rises;

    period = frame_beats(mode);
    foreach (rates[r]) begin
      int ks;
      ks = ks_working(rates[r]);
      job = make_job(8'(8'h90 + rates[r]), LIMIT, 1, apz_m_nominal_scale(ks, kb_of(mode)),
                     apz_m_nominal_erase(ks), 3, mode, rates[r]);
      frames.push_back(new_frame(seed * 100 + 10 * r, 0, 0, mode, rates[r]));
      frames[$].decode(job);
      check(frames[$].iters == 1 && frames[$].crc, $sformatf(
            "input: clean frame not passing at iteration 1, %s", mode_name(mode, rates[r])));
      show_frame("clean", frames[$]);
      frames.push_back(pick_frame(job, seed * 100 + 10 * r + 1, 1'b0, "working"));
      show_frame("working", frames[$]);
      frames.push_back(pick_frame(job, seed * 100 + 10 * r + 2, 1'b1, "weak"));
      show_frame("weak", frames[$]);
      repeat (3) jobs.push_back(job);
    end

    axi_random(80, 5, 20);
    u_slot_source.gap_percent = 30;
    setup_ring(8);
    set_sync(mode);
    reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_LOCK));
    push_job(jobs[0]);
    if (rates.size() > 1) push_job(jobs[3]);
    set_ctrl(1'b1, 1'b0);
    fork
      ring_consumer();
    join_none
    start_consumer();
    rises = irq_rises;
    start = slot_beats;
    foreach (frames[i]) feed_frame(frames[i].h);
    feed_on = 1'b1;

    // lock at the second marker, from clean input
    expect_lock(4 * period, "slot input");
    check(irq_rises != rises, "slot input: no rise of o_irq at lock");
    $display("%s: lock after %0d beats of clean input (second marker ends at %0d)", mode_name(
             mode, rates[0]), irq_rise_beats - start, period + marker_beats(mode));
    check(irq_rise_beats - start >= period + marker_beats(mode) &&
          irq_rise_beats - start <= period + marker_beats(mode) + LOCK_LATENCY,
          "slot input: lock not at the second marker");

    wait_records(frames.size(), 2 * frames.size() * period + 200_000, "slot input");
    consumer_stop();
    feed_wait_empty(1000);
    check_mode_records(frames, jobs, "slot input");
    free_frames(frames);
  endtask

  // through the encoder and the loopback, clean frames under early stopping, which pass at
  // iteration 1, then one with early stopping off, which runs to the limit
  task automatic modes_loopback(input int mode, input int rates[$]);
    localparam int LIMIT = 3;
    localparam int EARLY = 2;
    // at the reset scale of 2.0 a clean codeword at M = 128, or at M = 64 rate 2/3, fails
    localparam int SCALE = 48;
    top_frame        frames[$];
    job_t            jobs  [$];
    int              period;
    int unsigned     user_beats;
    period = frame_beats(mode);

    axi_random(80, 5, 20);
    u_data_source.gap_percent = 20;
    setup_ring(8);
    set_sync(mode);
    reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_LOCK));
    set_ctrl(1'b1, 1'b1);
    fork
      ring_consumer();
    join_none
    start_consumer();
    user_beats = 0;
    foreach (rates[r]) begin
      job_t early_job;
      job_t full_job;
      int   first;
      early_job = make_job(8'(8'hA0 + 2 * r), LIMIT, 1, SCALE, 40, EARLY, mode, rates[r]);
      full_job = make_job(8'(8'hA1 + 2 * r), LIMIT, 0, SCALE, 40, 1, mode, rates[r]);
      first = frames.size();
      for (int i = 0; i <= EARLY; i++) begin
        frames.push_back(new_frame(seed * 100 + 10 * r + i, 0, 0, mode, rates[r]));
        jobs.push_back((i < EARLY) ? early_job : full_job);
        frames[$].decode(jobs[$]);
        show_frame((i < EARLY) ? "loopback, early stopping" : "loopback, early stopping off",
                   frames[$]);
        user_beats += (frame_bytes(rates[r]) + 7) / 8;
      end
      check(frames[first].iters == 1 && frames[first].crc,
            "input: clean frame not passing at iteration 1");
      check(frames[$].iters == LIMIT, "input: frame without early stopping not at the limit");
      set_encoder(mode, rates[r]);
      push_job(early_job);
      push_job(full_job);
      for (int i = first; i < frames.size(); i++) send_user_frame(frames[i]);
      if (r == 0) expect_lock(4 * period, "loopback");
      wait_records(frames.size(), 2 * (EARLY + 1) * period + 200_000, $sformatf(
                   "loopback, %s", mode_name(mode, rates[r])));
    end
    consumer_stop();
    check_mode_records(frames, jobs, "loopback");
    reg_check(REG_CNT_ENC_FRAMES, 32'hFFFF_FFFF, frames.size(), "loopback: CNT_ENC_FRAMES");
    reg_check(REG_CNT_ENC_LEN_ERR, 32'hFFFF_FFFF, 0, "loopback: CNT_ENC_LEN_ERR");
    check_eq(u_data_source.beats_sent, user_beats, "loopback: user beats taken");
    check_eq(tx_beats_seen, 0, "loopback: tx beats offered");
    free_frames(frames);
  endtask

  // +mode= (0 to 3) selects the PPM order, +rate= 0, 1 or 2 for both, +path=slot or loopback
  task automatic test_modes();
    int    mode;
    int    rate;
    string path;
    int    rates[$];
    mode = MODE_M32;
    rate = 2;
    path = "slot";
    void'($value$plusargs("mode=%d", mode));
    void'($value$plusargs("rate=%d", rate));
    void'($value$plusargs("path=%s", path));
    if (rate == 2) rates = '{RATE_12, RATE_23};
    else rates = '{rate};
    u_watchdog.set_limit(longint'(rates.size()) * 12 * frame_beats(mode) + 400_000);
    $display("modes: %s input, M = %0d, %0d rates", path, ppm_order(mode), rates.size());
    if (path == "loopback") modes_loopback(mode, rates);
    else if (path == "slot") modes_slot(mode, rates);
    else fail($sformatf("unknown path %s", path));
  endtask
