  localparam logic [11:0] REG_CNT_CH_SEC = 12'h110;
  localparam logic [11:0] REG_CNT_CH_DED = 12'h114;
  localparam logic [11:0] REG_CNT_EXT_SEC = 12'h118;
  localparam logic [11:0] REG_WDOG = 12'h044;
  localparam logic [11:0] REG_CNT_WDOG_CW = 12'h12C;
  localparam logic [31:0] INJ_CHSTORE = 32'h1;
  localparam logic [31:0] CMD_ABORT_JOB = 32'h4;
  localparam int unsigned F_ECC_SEC = 3;
  localparam int unsigned F_WDOG = 5;
  localparam int unsigned F_ABORT = 6;
  localparam int unsigned IRQ_ECC_SEC = 6;

  // a record with extra flags that do not affect GOOD (ECC_SEC), otherwise as the model
  function automatic void check_decoded_sec(input top_record rec, input top_frame frame,
                                            input job_t job, input int unsigned seq,
                                            input string what);
    logic [7:0] status[STATUS_BYTES];
    if (!frame.decoded) frame.decode(job);
    expected_status(job, seq, frame.iters, frame.crc, frame.ovf, 32'h0, 1'b1, status);
    status[8][F_ECC_SEC] = 1'b1;
    compare_status(rec, status, what);
    check_eq(bytes_differing(rec.data, frame.decided), 0, $sformatf(
             "%s: frame bytes differing from the model's decisions", what));
  endfunction

  // keeps the job queue full from a list, one push whenever it holds fewer than two jobs
  bit   pusher_on = 1'b0;
  job_t pusher_jobs[$];

  task automatic job_pusher();
    while (pusher_on && pusher_jobs.size() != 0) begin
      logic [31:0] data;
      reg_read(REG_JOB_STATUS, data);
      if (data[1:0] < 2) push_job(pusher_jobs.pop_front());
      wait_cycles(40);
    end
  endtask

  // a counter polled from now until it reads nonzero, a record count is reached or a frame has
  // ended; the first nonzero read starts at first (0 when none) and the last zero read at zero
  task automatic ecc_first_count(input logic [11:0] addr, input int unsigned records,
                                 input int frame, output longint unsigned zero,
                                 output longint unsigned first);
    logic [31:0] data;
    longint unsigned start;
    zero = cycle;
    first = 0;
    while (records_valid() < records && frame_end_cycle.size() <= frame) begin
      start = cycle;
      reg_read(addr, data);
      if (data != 0) begin
        first = start;
        break;
      end
      zero = start;
    end
  endtask

  // cycle of the first address into a ring entry after a given cycle
  function automatic longint unsigned ecc_entry_address(input int unsigned entry,
                                                        input longint unsigned after,
                                                        input longint unsigned offset);
    longint unsigned base;
    base = ring_base + longint'(entry) * ENTRY_BYTES;
    foreach (u_memory.bursts[i]) begin
      if (u_memory.bursts[i].addr >= base && u_memory.bursts[i].addr < base + ENTRY_BYTES &&
          u_memory.bursts[i].aw_cycle + offset > after)
        return u_memory.bursts[i].aw_cycle + offset;
    end
    return 0;
  endfunction

  // single and double flips into the channel store and the extrinsic memory, each into one
  // codeword with nothing else in flight, and the codeword behind each arriving at once
  task automatic test_ecc();
    localparam int KS = 1200;
    localparam int KB = 10;
    localparam int LIMIT = 4;
    localparam int WARM = 0;
    localparam int CH_SEC = 1;
    localparam int CH_DED = 2;
    localparam int AFTER_CH_DED = 3;
    localparam int EXT_SEC = 4;
    localparam int EXT_DED = 8;
    localparam int AFTER_EXT_DED = 9;
    localparam int FRAMES = 10;
    top_frame        frames[$];
    top_record       list  [$];
    job_t            job;
    int              mode;
    int              period;
    logic     [31:0] data;
    logic     [31:0] sec_at_record;
    longint unsigned offset;
    longint unsigned sec_arm;
    longint unsigned sec_zero;
    longint unsigned sec_first;
    longint unsigned ded_arm;
    longint unsigned ded_zero;
    longint unsigned ded_first;
    mode = MODE_M16;
    void'($value$plusargs("mode=%d", mode));
    period = frame_beats(mode);
    u_watchdog.set_limit(longint'(FRAMES + 8) * period * 2 + 200_000);

    job = make_job(8'hE1, LIMIT, 1, apz_m_nominal_scale(KS, KB), apz_m_nominal_erase(KS), 0, mode);
    for (int i = 0; i < FRAMES; i++) begin
      bit erased;
      bit noisy;
      erased = i == EXT_SEC || i == EXT_DED;
      noisy = i == CH_SEC || i == CH_DED || i == AFTER_EXT_DED;
      frames.push_back(new_frame(seed * 100 + i, noisy ? KS : 0, KB, mode));
      clean_marker(frames[i].h);
      if (erased)
        erase_beats(frames[i].h, frames[i].shape.marker_beats, frames[i].shape.frame_beats - 1);
      frames[i].decode(job);
      $display("frame %0d: model iterations %0d, crc %0b", i, frames[i].iters, frames[i].crc);
      if (erased) check(frames[i].iters == LIMIT && !frames[i].crc, "input: erased frame passes");
      else if (!noisy) check(frames[i].iters == 1 && frames[i].crc, "input: clean frame not passing at iteration 1");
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
    foreach (frames[i]) feed_frame(frames[i].h);
    plan_frame_ends(frames, 0, FRAMES);
    feed_on = 1'b1;
    @(negedge clk);
    offset = cycle - u_memory.cycle;

    // channel store: armed while the codeword fills
    wait_frame_end(CH_SEC - 1);
    wait_cycles(period / 4);
    $display("%0d: single flip armed into the channel store", cycle);
    reg_write(REG_INJ_CMD, INJ_CHSTORE);
    wait_frame_end(CH_DED - 1);
    wait_cycles(period / 4);
    $display("%0d: double flip armed into the channel store", cycle);
    reg_write(REG_INJ_CMD, INJ_CHSTORE | INJ_DOUBLE);

    // extrinsic memory: armed in the codeword's second inner pass, the next one still filling
    // The delay is a fixed fraction of the frame period because the passes scale with the order.
    // Only an arm from about 0.53 to 0.56 of a period reaches that pass at both M = 16 and 128.
    wait_frame_end(EXT_SEC);
    reg_check(REG_CNT_EXT_SEC, 32'hFFFF_FFFF, 0, "CNT_EXT_SEC before the single flip into the extrinsic memory");
    while (cycle < frame_end_cycle[EXT_SEC] + period * 11 / 20) @(posedge clk);
    $display("%0d: single flip armed into the extrinsic memory", cycle);
    sec_arm = cycle;
    reg_write(REG_INJ_CMD, INJ_EXTR);
    ecc_first_count(REG_CNT_EXT_SEC, EXT_SEC + 1, EXT_DED, sec_zero, sec_first);
    while (records_valid() <= EXT_SEC && frame_end_cycle.size() <= EXT_DED) @(posedge clk);
    check(records_valid() > EXT_SEC, "testbench: single-flip codeword not reported before the double-flip codeword ended");
    reg_read(REG_CNT_EXT_SEC, sec_at_record);
    wait_frame_end(EXT_DED);
    reg_check(REG_CNT_EXT_DED, 32'hFFFF_FFFF, 0, "CNT_EXT_DED before the double flip into the extrinsic memory");
    while (cycle < frame_end_cycle[EXT_DED] + period * 11 / 20) @(posedge clk);
    $display("%0d: double flip armed into the extrinsic memory", cycle);
    ded_arm = cycle;
    reg_write(REG_INJ_CMD, INJ_EXTR | INJ_DOUBLE);
    ecc_first_count(REG_CNT_EXT_DED, EXT_DED + 1, FRAMES, ded_zero, ded_first);

    wait_records(FRAMES, longint'(FRAMES) * period * 2 + 200_000, "ecc");
    consumer_stop();
    wait_cycles(50);
    check_sequence(0, 0, FRAMES, list);
    if (list.size() != FRAMES) return;

    foreach (list[i]) begin
      string what;
      what = $sformatf("seq %0d", i);
      case (i)
        CH_SEC: check_decoded_sec(list[i], frames[i], job, i, "single flip in the channel store");
        EXT_SEC: check_decoded_sec(list[i], frames[i], job, i, "single flip in the extrinsic memory");
        CH_DED: begin
          check_stopped(list[i], frames[i], job, i, F_ECC_DED, "double flip in the channel store");
          check_eq(list[i].iters(), 0, "double flip in the channel store: ITERS (first inner pass reads it)");
        end
        EXT_DED: begin
          check_stopped(list[i], frames[i], job, i, F_ECC_DED, "double flip in the extrinsic memory");
          check_eq(list[i].iters(), 1,
                   "double flip in the extrinsic memory: ITERS (a flip written in the second inner pass is read before the second outer pass completes)");
        end
        default: check_decoded(list[i], frames[i], job, i, what);
      endcase
    end
    reg_read(REG_CNT_CH_SEC, data);
    $display("CNT_CH_SEC %0d, ITERS of the codeword %0d", data, list[CH_SEC].iters());
    check(data >= list[CH_SEC].iters() && data != 0, "CNT_CH_SEC below one count for every inner pass");
    reg_read(REG_CNT_CH_DED, data);
    check(data != 0, "CNT_CH_DED after the double flip in the channel store");
    reg_read(REG_CNT_EXT_SEC, data);
    check(data != 0, "CNT_EXT_SEC after the single flip in the extrinsic memory");
    check_eq(data, sec_at_record, "CNT_EXT_SEC changed after the single-flip codeword's record");
    reg_read(REG_CNT_EXT_DED, data);
    check(data != 0, "CNT_EXT_DED after the double flip in the extrinsic memory");

    // each extrinsic flip read while its own codeword decoded, after its first iteration and, for
    // the single flip, before its last; a decode to the limit gives the length of an iteration
    begin
      longint unsigned start;
      longint unsigned finish;
      longint unsigned iteration;
      start = frame_end_cycle[EXT_SEC];
      finish = ecc_entry_address(EXT_SEC % ring_entries, start, offset);
      iteration = (finish - start) / LIMIT;
      $display("single flip: decode of seq %0d from %0d to %0d (%0d cycles an iteration), armed at +%0d, counted from +%0d to +%0d",
               EXT_SEC, start, finish, iteration, sec_arm - start, sec_zero - start, sec_first - start);
      check(finish > start, "single flip: no address of its codeword's record");
      check(sec_arm > start && sec_arm + 8 < finish, "single flip: armed outside its codeword's decode");
      check(sec_first != 0, "single flip: CNT_EXT_SEC still 0 at its codeword's record");
      if (sec_first != 0 && finish > start) begin
        check(sec_first > start + iteration, "single flip: counted in its codeword's first iteration");
        check(sec_zero + iteration < finish, "single flip: counted in its codeword's last iteration");
      end
      start = frame_end_cycle[EXT_DED];
      finish = ecc_entry_address(EXT_DED % ring_entries, start, offset);
      $display("double flip: seq %0d stopped at %0d, %0d after its last beat, armed at +%0d, counted from +%0d to +%0d",
               EXT_DED, finish, finish - start, ded_arm - start, ded_zero - start, ded_first - start);
      check(finish > start, "double flip: no address of its codeword's record");
      check(ded_arm > start && ded_arm + 8 < finish, "double flip: armed outside its codeword's decode");
      check(ded_first != 0, "double flip: CNT_EXT_DED still 0 at its codeword's record");
      check(ded_zero < finish, "double flip: counted only after its codeword's decode ended");
    end
    reg_check(REG_IRQ_STATUS, 32'((1 << IRQ_ECC_SEC) | (1 << IRQ_ECC_DED)),
              32'((1 << IRQ_ECC_SEC) | (1 << IRQ_ECC_DED)), "IRQ_STATUS ECC_SEC and ECC_DED");
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, "CNT_DROP_CW");
    free_frames(frames);
  endtask

  // abort and watchdog stops after at least one completed outer pass, with the next codeword
  // arriving at once; the stopped codewords run with early stopping off, so their last completed
  // pass has a passing CRC
  task automatic test_cancel_late();
    localparam int KS = 1200;
    localparam int KB = 10;
    localparam int LIMIT = 8;
    localparam int ABORT_1 = 0;
    localparam int ABORT_2 = 3;
    localparam int WDOG_CW = 6;
    localparam int FRAMES = 11;
    localparam int WDOG_CYCLES_M16 = 5_500;
    top_frame    frames[$];
    top_record   list  [$];
    job_t        jobs  [$];
    int          job_of[FRAMES];
    int          period;
    int unsigned delay;
    int unsigned with_data;
    int          mode;
    int          stretch;
    int          wdog_cycles;
    mode = MODE_M16;
    void'($value$plusargs("mode=%d", mode));
    period = frame_beats(mode);
    // an iteration at M = 128 takes about three times as long as at M = 16
    stretch = (mode == MODE_M128) ? 3 : 1;
    wdog_cycles = WDOG_CYCLES_M16 * stretch;
    u_watchdog.set_limit(longint'(FRAMES + 6) * period * 2 + 200_000);

    // jobs in queue order: a stopped codeword each for the first, third and fifth
    jobs.push_back(make_job(8'hC1, LIMIT, 0, apz_m_nominal_scale(KS, KB), apz_m_nominal_erase(KS), 1,
                            mode));
    jobs.push_back(make_job(8'hC2, LIMIT, 1, jobs[0].scale, jobs[0].erase, 2, mode));
    jobs.push_back(make_job(8'hC3, LIMIT, 0, jobs[0].scale, jobs[0].erase, 1, mode));
    jobs.push_back(make_job(8'hC4, LIMIT, 1, jobs[0].scale, jobs[0].erase, 2, mode));
    jobs.push_back(make_job(8'hC5, LIMIT, 0, jobs[0].scale, jobs[0].erase, 1, mode));
    jobs.push_back(make_job(8'hC6, LIMIT, 1, jobs[0].scale, jobs[0].erase, 0, mode));
    job_of = '{0, 1, 1, 2, 3, 3, 4, 5, 5, 5, 5};
    for (int i = 0; i < FRAMES; i++) begin
      bit noisy;
      noisy = i == 8 || i == 9;
      frames.push_back(new_frame(seed * 100 + i, noisy ? KS : 0, KB, mode));
      clean_marker(frames[i].h);
      frames[i].decode(jobs[job_of[i]]);
      $display("frame %0d: job 0x%02h, model iterations %0d, crc %0b", i, jobs[job_of[i]].id,
               frames[i].iters, frames[i].crc);
    end
    check(frames[ABORT_1].iters == LIMIT && frames[ABORT_1].crc, "input: stopped codeword without a passing CRC at the limit");

    axi_random(90, 5, 10);
    u_slot_source.gap_percent = 0;
    setup_ring(16);
    set_sync(mode);
    reg_write(REG_WDOG, 0);
    push_job(jobs[0]);
    push_job(jobs[1]);
    pusher_jobs.delete();
    for (int j = 2; j < jobs.size(); j++) pusher_jobs.push_back(jobs[j]);
    pusher_on = 1'b1;
    reg_write(REG_IRQ_STATUS, 32'h1FFF);
    reg_write(REG_CTRL, CTRL_ENABLE);
    fork
      ring_consumer();
      job_pusher();
    join_none
    start_consumer();
    foreach (frames[i]) feed_frame(frames[i].h);
    plan_frame_ends(frames, 0, FRAMES);
    feed_on = 1'b1;

    // aborts in the second or third iteration
    wait_frame_end(ABORT_1);
    rng = rng_next(rng);
    delay = (3_000 + rng % 1_500) * stretch;
    wait_cycles(delay);
    $display("%0d: abort of job 0x%02h, %0d cycles after the last beat", cycle, jobs[0].id, delay);
    reg_write(REG_JOB_CMD, CMD_ABORT_JOB | 32'(jobs[0].id) << 8);
    wait_frame_end(ABORT_2);
    rng = rng_next(rng);
    delay = (4_000 + rng % 2_000) * stretch;
    wait_cycles(delay);
    $display("%0d: abort of job 0x%02h, %0d cycles after the last beat", cycle, jobs[2].id, delay);
    reg_write(REG_JOB_CMD, CMD_ABORT_JOB | 32'(jobs[2].id) << 8);

    // watchdog on from the second stopped codeword's record until the third one's
    wait_records(ABORT_2 + 1, 20 * period, "second aborted record");
    reg_write(REG_WDOG, wdog_cycles);
    $display("%0d: watchdog at %0d cycles", cycle, wdog_cycles);
    wait_records(WDOG_CW + 1, 20 * period, "watchdog record");
    reg_write(REG_WDOG, 0);
    $display("%0d: watchdog off", cycle);

    wait_records(FRAMES, 40 * period, "cancel-late");
    pusher_on = 1'b0;
    consumer_stop();
    wait_cycles(50);
    check_sequence(0, 0, FRAMES, list);
    if (list.size() != FRAMES) return;
    with_data = 0;
    foreach (list[i]) begin
      string what;
      what = $sformatf("seq %0d", i);
      if (i == ABORT_1 || i == ABORT_2 || i == WDOG_CW) begin
        what = (i == WDOG_CW) ? "watchdog" : $sformatf("abort at seq %0d", i);
        check_stopped(list[i], frames[i], jobs[job_of[i]], i, (i == WDOG_CW) ? F_WDOG : F_ABORT,
                      what);
        check(list[i].iters() >= 1, $sformatf("%s: ITERS %0d, the stop came before the first outer pass ended",
                                              what, list[i].iters()));
        check(list[i].flag(F_CRC_OK) == (list[i].iters() != 0), $sformatf(
              "%s: CRC_OK not that of the last completed pass", what));
        if (list[i].flag(F_HAS_DATA)) with_data++;
      end else begin
        check_decoded(list[i], frames[i], jobs[job_of[i]], i, what);
      end
    end
    $display("%0d of 3 stopped codewords reported with frame bytes", with_data);
    reg_check(REG_CNT_WDOG_CW, 32'hFFFF_FFFF, 1, "CNT_WDOG");
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, "CNT_DROP_CW");
    reg_check(REG_CNT_RECORDS, 32'hFFFF_FFFF, FRAMES, "CNT_RECORDS");
    free_frames(frames);
  endtask
