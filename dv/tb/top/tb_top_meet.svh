  localparam logic [11:0] REG_CNT_FAILED_CW = 12'h128;
  localparam longint unsigned NO_CYCLE = 64'hFFFF_FFFF_FFFF_FFFF;

  // +invert turns one expectation of each test below around, which must then fail
  bit invert = 1'b0;
  initial invert = $test$plusargs("invert");

  // access phases of logged APB writes to one address
  function automatic void logged_writes(input logic [11:0] addr, ref longint unsigned cycles[$]);
    cycles.delete();
    foreach (apb_log[i]) if (apb_log[i].write && apb_log[i].addr == addr) cycles.push_back(apb_log[i].cycle);
  endfunction

  // two writes queued together, so that their access phases are two cycles apart
  task automatic write_pair(input logic [11:0] first_addr, input logic [31:0] first_value,
                            input logic [11:0] second_addr, input logic [31:0] second_value,
                            input string what);
    longint unsigned first_cycles[$];
    longint unsigned second_cycles[$];
    apb_idle();
    apb_log.delete();
    apb_log_on = 1'b1;
    fork
      begin
        logic slverr;
        u_apb.write(first_addr, first_value, 4'hF, slverr);
      end
    join_none
    fork
      begin
        logic slverr;
        u_apb.write(second_addr, second_value, 4'hF, slverr);
      end
    join_none
    @(negedge clk);
    apb_idle();
    apb_log_on = 1'b0;
    logged_writes(first_addr, first_cycles);
    logged_writes(second_addr, second_cycles);
    check(first_cycles.size() == 1 && second_cycles.size() == 1 &&
          second_cycles[0] == first_cycles[0] + 2, $sformatf(
          "testbench: %s not two cycles after the first write", what));
    if (first_cycles.size() == 1 && second_cycles.size() == 1)
      $display("%0d: %s, access phases in cycles %0d and %0d", cycle, what, first_cycles[0],
               second_cycles[0]);
  endtask

  // JOB_CMD.ABORT during a soft reset reaches no codeword. It is written two cycles after the
  // soft-reset write, in a drain held by an address, and later in the datapath reset, each with
  // codewords of the aborted id in flight. Written two cycles before the soft-reset write, it
  // ends the head job instead, so that the soft reset then ends the waiting job.
  task automatic test_abort_soft();
    localparam int FRAMES = 18;
    int          frame_of_seq[16] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 15, 16, 17};
    int          job_of_seq[16] = '{0, 0, 0, 0, 1, 1, 1, 1, 1, 1, 2, 2, 2, 4, 4, 4};
    top_frame    frames[$];
    top_record   list  [$];
    job_t        jobs  [5];
    logic [31:0] data;
    int unsigned count;
    int unsigned recorded;
    u_watchdog.set_limit(400_000);

    for (int j = 0; j < 5; j++) jobs[j] = make_job(8'(8'hD1 + j), 3, 0, 16, 40, 0);
    for (int i = 0; i < FRAMES; i++) frames.push_back(new_frame(seed * 100 + i, 0, 0));
    axi_random(100, 0, 0);
    u_slot_source.gap_percent = 0;
    setup_ring(16);
    push_job(jobs[0]);
    push_job(jobs[1]);
    reg_write(REG_IRQ_STATUS, 32'h1FFF);
    reg_write(REG_CTRL, CTRL_ENABLE);
    fork
      ring_consumer();
    join_none
    start_consumer();
    for (int i = 0; i < 4; i++) feed_frame(frames[i].h);
    feed_on = 1'b1;

    // abort of the ended head job two cycles after the soft-reset write, in a held drain
    wait_records(1, 100_000, "first record");
    u_memory.aw_stall = 1'b1;
    wait_cycles(1);
    while (!awvalid) @(posedge clk);
    consumer_stop();
    feed_wait_empty(100_000);
    wait_cycles(300);
    reg_check(REG_STATUS, 32'h10, 32'h10, "STATUS.BUSY before the first soft reset");
    recorded = records_valid();
    write_pair(REG_CTRL, CTRL_ENABLE | CTRL_SOFT_RESET, REG_JOB_CMD,
               JOB_CMD_ABORT | 32'(jobs[0].id) << 8, "abort after the soft-reset write");
    reg_check(REG_JOB_STATUS, 32'h07FF_FF03,
              collide_job_status(1, jobs[1].id, jobs[0].id, END_SOFT_RESET),
              "JOB_STATUS in the drain, after an abort of the ended job");
    reg_check(REG_NEXT_SEQ, 32'hFFFF, 4, "NEXT_SEQ in the first soft reset");
    wait_cycles(1_000);
    reg_check(REG_CTRL, CTRL_SOFT_RESET, CTRL_SOFT_RESET, "CTRL.SOFT_RESET with the drain held");
    check_eq(records_valid(), recorded, "records written in the held drain");
    u_memory.aw_stall = 1'b0;
    reg_wait(REG_CTRL, CTRL_SOFT_RESET, 0, 20_000, "CTRL.SOFT_RESET cleared");
    reg_check(REG_JOB_STATUS, 32'h07FF_FF03,
              collide_job_status(1, jobs[1].id, jobs[0].id, invert ? END_BY_ABORT : END_SOFT_RESET),
              "JOB_STATUS after the first soft reset");
    reg_check(REG_CNT_FAILED_CW, 32'hFFFF_FFFF, 0, "CNT_FAILED after an abort in the drain");

    // abort of the head job's id in the datapath reset, with a job waiting
    start_consumer();
    for (int i = 4; i < 10; i++) feed_frame(frames[i].h);
    feed_wait_empty(100_000);
    wait_cycles(2_000);
    push_job(jobs[2]);
    consumer_stop();
    reg_check(REG_STATUS, 32'h10, 32'h10, "STATUS.BUSY before the second soft reset");
    collide_write_in_reset(REG_JOB_CMD, JOB_CMD_ABORT | 32'(jobs[1].id) << 8, 0,
                           "abort in the datapath reset");
    check(!collide_ready_access, "testbench: abort not in the datapath reset");
    reg_check(REG_JOB_STATUS, 32'h07FF_FF03,
              collide_job_status(1, jobs[2].id, jobs[1].id, END_SOFT_RESET),
              "JOB_STATUS after an abort in the datapath reset");
    reg_check(REG_NEXT_SEQ, 32'hFFFF, 10, "NEXT_SEQ after the second soft reset");
    reg_check(REG_CNT_FAILED_CW, 32'hFFFF_FFFF, 0, "CNT_FAILED after an abort in the datapath reset");
    start_consumer();
    for (int i = 10; i < 13; i++) feed_frame(frames[i].h);
    feed_wait_empty(100_000);
    drain_records(100_000, count);
    check_eq(count, 13, "codewords accepted before the third soft reset");

    // abort of the head job two cycles before the soft-reset write
    push_job(jobs[3]);
    consumer_stop();
    reg_check(REG_JOB_STATUS, 32'h07FF_FF03,
              collide_job_status(2, jobs[2].id, jobs[1].id, END_SOFT_RESET),
              "JOB_STATUS before the third soft reset");
    reg_write(REG_IRQ_STATUS, 32'h1FFF);
    write_pair(REG_JOB_CMD, JOB_CMD_ABORT | 32'(jobs[2].id) << 8, REG_CTRL,
               CTRL_ENABLE | CTRL_SOFT_RESET, "soft reset after an abort of the head job");
    reg_wait(REG_CTRL, CTRL_SOFT_RESET, 0, 20_000, "CTRL.SOFT_RESET cleared");
    reg_check(REG_JOB_STATUS, 32'h07FF_FF03, collide_job_status(0, 8'd0, jobs[3].id, END_SOFT_RESET),
              "JOB_STATUS after an abort two cycles before the soft-reset write");
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_JOB_END), 32'(1 << IRQ_JOB_END), "IRQ_STATUS.JOB_END");

    // no job through two codewords, then a last job
    start_consumer();
    for (int i = 13; i < 15; i++) feed_frame(frames[i].h);
    feed_wait_empty(100_000);
    wait_cycles(500);
    reg_check(REG_NEXT_SEQ, 32'hFFFF, 13, "NEXT_SEQ with the queue empty");
    push_job(jobs[4]);
    for (int i = 15; i < FRAMES; i++) feed_frame(frames[i].h);
    feed_wait_empty(100_000);
    drain_records(100_000, count);
    consumer_stop();
    check_eq(count, 16, "codewords accepted");

    check_sequence(0, 0, 16, list);
    if (list.size() == 16) begin
      foreach (list[i]) begin
        string what;
        what = $sformatf("seq %0d (frame %0d)", i, frame_of_seq[i]);
        if (list[i].flag(F_LOST_RESET)) begin
          check(i >= 1 && i < 4 || i >= 4 && i < 10, $sformatf(
                "%s: lost to reset, but not in flight at a soft reset", what));
          $display("%s: lost to reset", what);
        end else begin
          check_decoded(list[i], frames[frame_of_seq[i]], jobs[job_of_seq[i]], i, what);
        end
      end
      check(list[1].flag(F_LOST_RESET) && list[3].flag(F_LOST_RESET),
            "codewords in flight at the first soft reset not lost to it");
    end
    reg_check(REG_CNT_FAILED_CW, 32'hFFFF_FFFF, 0, "CNT_FAILED at the end");
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, "CNT_DROP_CW");
    reg_check(REG_JOB_STATUS, 32'h07FF_FF03, collide_job_status(1, jobs[4].id, jobs[3].id, END_SOFT_RESET),
              "JOB_STATUS at the end");
    free_frames(frames);
  endtask

  // RING_RD_IDX written next to the first cycle in which the DMA finds the ring full. The start
  // of a record that waits for nothing is measured after the status response of the record ahead,
  // and the cycles from a read-index write to the first address in a long wait. The write in the
  // first full check then delays the record by exactly one cycle, one a cycle earlier by none, and
  // one a cycle later by two.
  longint unsigned ring_status_end = 0;

  task automatic ring_wait_status_end(input int unsigned entry, input int unsigned from_burst,
                                      input string what);
    longint unsigned addr;
    longint unsigned start;
    addr = ring_base + longint'(ENTRY_BYTES) * entry + STATUS_OFFSET;
    ring_status_end = 0;
    start = cycle;
    while (ring_status_end == 0 && cycle - start < 100_000) begin
      @(negedge clk);
      for (int i = from_burst; i < u_memory.bursts.size(); i++)
        if (u_memory.bursts[i].addr == addr && u_memory.bursts[i].last_w_cycle != NO_CYCLE)
          ring_status_end = u_memory.bursts[i].last_w_cycle;
    end
    check(ring_status_end != 0, $sformatf("%s: status burst into entry %0d not written", what, entry));
  endtask

  function automatic longint unsigned ring_start_after(input longint unsigned from);
    foreach (rules_record_start[i]) if (rules_record_start[i] > from) return rules_record_start[i];
    return 0;
  endfunction

  // a read-index write late in a full-ring wait; returns the cycles from its access phase to the
  // first address of the waiting record
  task automatic ring_late_write(input int unsigned index, input string what,
                                 output int unsigned delay);
    longint unsigned access;
    longint unsigned start;
    access = cycle + 8;
    collide_write_at(REG_RING_RD_IDX, index, access, what);
    collide_settle(what);
    wait_cycles(40);
    check_eq(rules_starts_between(access - 4_000, access), 0, $sformatf(
             "%s: records started with the ring full", what));
    start = ring_start_after(access);
    check(start != 0, $sformatf("%s: no record started", what));
    delay = int'(start - access);
    $display("%s: first address %0d cycles after the access phase", what, delay);
  endtask

  task automatic test_ring_first();
    localparam int unsigned FRAMES = 9;
    localparam int unsigned RING = 3;
    localparam int unsigned RESPONSE_DELAY = 40;
    top_frame        frames[$];
    top_record       list  [$];
    job_t            job;
    longint unsigned status_end;
    longint unsigned response;
    longint unsigned start;
    int unsigned     start_delay;
    int unsigned     response_delay;
    int unsigned     write_delay[$];
    int unsigned     delay;
    int unsigned     placed[3] = '{3, 5, 7};
    int              offset[3] = '{-1, 0, 1};
    u_watchdog.set_limit(300_000);

    job = make_job(8'h5A, 3, 1, 16, 40, 0);
    for (int i = 0; i < FRAMES; i++) begin
      frames.push_back(new_frame(seed * 100 + i, 0, 0));
      frames[i].decode(job);
      check(frames[i].iters == 1 && frames[i].crc, "input: clean frame not passing at iteration 1");
    end
    axi_random(100, RESPONSE_DELAY, 0);
    u_memory.b_stall = 1'b1;
    u_slot_source.gap_percent = 0;
    setup_ring(RING);
    push_job(job);
    reg_write(REG_IRQ_STATUS, 32'h1FFF);
    reg_write(REG_CTRL, CTRL_ENABLE);

    // responses held until four codewords are decoded, so that record 1 waits for record 0
    for (int i = 0; i < 5; i++) feed_frame(frames[i].h);
    feed_on = 1'b1;
    feed_wait_empty(100_000);
    wait_cycles(100);
    u_memory.b_stall = 1'b0;
    wait_records(2, 20_000, "records 0 and 1");
    start = ring_start_after(records[0].cycle);
    check(start != 0 && start < records[1].cycle, "record 1 not started after record 0");
    start_delay = int'(start - records[0].cycle);
    foreach (u_memory.bursts[i])
      if (u_memory.bursts[i].addr == ring_base + STATUS_OFFSET)
        response_delay = int'(records[0].cycle - u_memory.bursts[i].last_w_cycle);
    $display("record 1 starts %0d cycles after the status response of record 0, which follows its last beat by %0d",
             start_delay, response_delay);

    // ring full behind record 1: each round frees an entry late in the wait of one record, then
    // frees the next one placed next to the first check of the record behind it
    for (int round = 0; round < 3; round++) begin
      int unsigned     late;
      int unsigned     next;
      int unsigned     bursts_before;
      longint unsigned access;
      longint unsigned expected_response;
      string           what;
      late = placed[round] - 1;
      next = placed[round];
      if (round != 0) begin
        for (int i = 2 * round + 3; i < 2 * round + 5; i++) feed_frame(frames[i].h);
        feed_wait_empty(100_000);
      end
      wait_cycles(5_000);
      check_eq(records_valid(), late, $sformatf("records before the wait of record %0d", late));
      reg_check(REG_RING_WR_IDX, 32'hFFFF, late % RING, $sformatf("RING_WR_IDX with record %0d waiting", late));

      bursts_before = u_memory.bursts.size();
      ring_late_write((late - 1) % RING, $sformatf("record %0d released late in its wait", late), delay);
      write_delay.push_back(delay);

      // the write placed from the status response of the record ahead
      what = $sformatf("record %0d, read index written %0d cycles from the first full check", next,
                       offset[round]);
      ring_wait_status_end(late % RING, bursts_before, what);
      expected_response = ring_status_end + response_delay;
      access = expected_response + start_delay - (write_delay[0] - 1) + longint'(offset[round]);
      collide_write_at(REG_RING_RD_IDX, late % RING, access, what);
      collide_settle(what);
      wait_records(next, 1_000, what);
      response = records[next-1].cycle;
      check_eq(response, expected_response, $sformatf("testbench: %s: status response of record %0d",
                                                      what, late));
      wait_cycles(40);
      start = ring_start_after(response);
      check(start != 0, $sformatf("%s: no record started", what));
      $display("%s: first address %0d cycles after the status response ahead (%0d without a wait)",
               what, start - response, start_delay);
      check_eq(start - response, longint'(start_delay) + longint'(offset[round]) + 1 + longint'(invert && round == 0), $sformatf(
               "%s: cycles from the status response ahead to the first address", what));
    end

    // the last record released, and every record against the model
    wait_cycles(5_000);
    ring_late_write(7 % RING, "record 8 released late in its wait", delay);
    write_delay.push_back(delay);
    foreach (write_delay[i])
      check_eq(write_delay[i], write_delay[0], "cycles from a late read-index write to the first address");
    wait_records(FRAMES, 20_000, "ring-first");
    wait_cycles(500);
    check_sequence(0, 0, FRAMES, list);
    if (list.size() == FRAMES)
      foreach (list[i]) check_decoded(list[i], frames[i], job, i, $sformatf("seq %0d", i));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, "CNT_DROP_CW");
    free_frames(frames);
  endtask

  // INJ_CMD with its access phase in the first cycle after the datapath reset, while
  // STATUS.SOFT_BUSY still reads 1, is lost, and one written a cycle later acts
  task automatic test_inj_release();
    localparam int unsigned FRAMES = 6;
    top_frame        frames[$];
    top_record       list  [$];
    job_t            jobs  [3];
    logic     [31:0] counts[4];
    logic     [31:0] counts_before[4];
    u_watchdog.set_limit(300_000);

    for (int j = 0; j < 3; j++) jobs[j] = make_job(8'(8'h71 + j), 4, 1, 16, 40, 0);
    for (int i = 0; i < FRAMES; i++) begin
      frames.push_back(new_frame(seed * 100 + i, 0, 0));
      frames[i].decode(jobs[0]);
      check(frames[i].iters == 1 && frames[i].crc, "input: clean frame not passing at iteration 1");
    end
    axi_random(100, 0, 0);
    u_slot_source.gap_percent = 0;
    setup_ring(16);
    push_job(jobs[0]);
    reg_write(REG_IRQ_STATUS, 32'h1FFF);
    reg_write(REG_CTRL, CTRL_ENABLE);
    fork
      ring_consumer();
    join_none
    start_consumer();
    rules_feed_and_wait(frames, 0, 2, 2, "lock");

    // double arm in the first cycle after the datapath reset
    consumer_stop();
    push_job(jobs[1]);
    collide_arm_in_reset(INJ_CHSTORE | INJ_EXTR | INJ_DOUBLE, 2, "arm in the first cycle after the reset");
    check(collide_ready_access && collide_access == collide_release, $sformatf(
          "testbench: arm not in the first cycle after the datapath reset (access %0d, release %0d)",
          collide_access, collide_release));
    start_consumer();
    rules_feed_and_wait(frames, 2, 2, 4, "after the arm in the first cycle after the reset");
    rules_ecc_counters(counts);
    foreach (counts[i])
      check_eq(counts[i], invert ? 1 : 0, $sformatf("ECC counter %0d after an arm in the first cycle after the reset", i));

    // single arm one cycle later, when the soft reset is complete
    rules_ecc_counters(counts_before);
    consumer_stop();
    push_job(jobs[2]);
    collide_arm_in_reset(INJ_CHSTORE | INJ_EXTR, 3, "arm in the second cycle after the reset");
    check(collide_ready_access && collide_access == collide_release + 1, $sformatf(
          "testbench: arm not in the second cycle after the datapath reset (access %0d, release %0d)",
          collide_access, collide_release));
    start_consumer();
    rules_feed_and_wait(frames, 4, 2, 6, "after the arm in the second cycle after the reset");
    rules_ecc_counters(counts);
    check(counts[0] > counts_before[0], "arm in the second cycle after the reset: CNT_CH_SEC unchanged");
    check_eq(counts[1], counts_before[1], "arm in the second cycle after the reset: CNT_CH_DED");
    check(counts[2] > counts_before[2], "arm in the second cycle after the reset: CNT_EXT_SEC unchanged");
    check_eq(counts[3], counts_before[3], "arm in the second cycle after the reset: CNT_EXT_DED");
    consumer_stop();

    check_sequence(0, 0, FRAMES, list);
    if (list.size() == FRAMES) begin
      foreach (list[i]) begin
        string what;
        what = $sformatf("seq %0d", i);
        if (i == 4) check_decoded_sec(list[i], frames[i], jobs[2], i, what);
        else check_decoded(list[i], frames[i], jobs[i / 2], i, what);
      end
    end
    free_frames(frames);
  endtask

  // pass starts and ends of every codeword, from the extrinsic checker's ports
  class pass_times;
    longint unsigned inner_start[$];
    longint unsigned inner_done[$];
    longint unsigned outer_start[$];
    longint unsigned outer_done[$];
  endclass

  pass_times passes[int];
  int        inner_seq = -1;
  int        outer_seq = -1;

  function automatic pass_times passes_of(input int seq);
    if (!passes.exists(seq)) passes[seq] = new;
    return passes[seq];
  endfunction

  always @(posedge clk) begin
    if (rst_n && u_dut.u_ext_check.i_rst_n) begin
      pass_times times;
      if (u_dut.u_ext_check.i_in_done && inner_seq >= 0) begin
        times = passes_of(inner_seq);
        times.inner_done.push_back(cycle);
      end
      if (u_dut.u_ext_check.i_out_done && outer_seq >= 0) begin
        times = passes_of(outer_seq);
        times.outer_done.push_back(cycle);
      end
      if (u_dut.u_ext_check.i_in_start) begin
        inner_seq = int'(u_dut.u_ext_check.i_in_desc.seq);
        times = passes_of(inner_seq);
        times.inner_start.push_back(cycle);
      end
      if (u_dut.u_ext_check.i_out_start) begin
        outer_seq = int'(u_dut.u_ext_check.i_out_desc.seq);
        times = passes_of(outer_seq);
        times.outer_start.push_back(cycle);
      end
    end
  end

  // a stop placed at one end of a pass of a codeword that decodes alone. Expiry is the cycle of
  // the watchdog expiry, or of an abort one cycle after its access phase. The record then has
  // the flag and the passes that the interface specification gives for that cycle.
  localparam int unsigned FLAG_WATCHDOG = 5;
  localparam int PASS_INNER = 0;
  localparam int PASS_OUTER = 1;

  // how the stop is placed: an abort of the codeword's job, a WDOG_CYCLES write of 1 in the cycle
  // before the expiry, a WDOG_CYCLES write soon after the binding that counts to the expiry, or a
  // limit the codeword would pass early, cleared after the binding and written again before the
  // expiry
  localparam int STOP_ABORT = 0;
  localparam int STOP_WDOG_NOW = 1;
  localparam int STOP_WDOG_BOUND = 2;
  localparam int STOP_WDOG_ZERO = 3;
  localparam int ZERO_LIMIT = 500;
  localparam int EITHER = 2;

  typedef struct {
    int    kind;
    int    pass;
    int    expiry;
    int    iters;
    bit    flagged;
    int    has_data;
    string what;
  } stop_case_t;

  function automatic stop_case_t stop_case(input int kind, input int pass, input int expiry,
                                           input int iters, input bit flagged, input int has_data,
                                           input string what);
    stop_case_t c;
    c.kind = kind;
    c.pass = pass;
    c.expiry = expiry;
    c.iters = iters;
    c.flagged = flagged;
    c.has_data = has_data;
    c.what = what;
    return c;
  endfunction

  // a stopped or finished record against the model at the passes the case gives
  function automatic void check_stop_record(input top_record rec, input top_frame frame,
                                            input job_t job, input int unsigned seq,
                                            input int unsigned flag, input stop_case_t c);
    logic [7:0] status[STATUS_BYTES];
    logic [7:0] decided[];
    bit         crc;
    bit         has_data;
    if (!c.flagged) begin
      check_decoded(rec, frame, job, seq, c.what);
      return;
    end
    if (!frame.decoded) frame.decode(job);
    crc = c.iters != 0 && apz_m_crc_ok(frame.h, 2 * c.iters) != 0;
    has_data = (c.has_data == EITHER) ? rec.flag(F_HAS_DATA) : 1'(c.has_data);
    expected_status(job, seq, c.iters, crc, frame.ovf, 32'(1 << flag), has_data, status);
    compare_status(rec, status, c.what);
    if (rec.flag(F_HAS_DATA) && rec.iters() != 0) begin
      frame.decisions(2 * rec.iters(), decided);
      check_eq(bytes_differing(rec.data, decided), 0, $sformatf(
               "%s: frame bytes differing from the model's decisions", c.what));
    end
    $display("%s: ITERS %0d, FLAGS 0x%03h", c.what, rec.iters(), rec.flags());
  endfunction

  // pass times from the last slot beat: end of inner pass 2, ends and starts of outer passes 1
  // and 2, start of inner pass 2
  localparam int TIMES = 6;

  function automatic void pass_offsets(input int seq, input longint unsigned last_beat,
                                       output longint unsigned offsets[TIMES]);
    pass_times times;
    times = passes_of(seq);
    offsets = '{default: 0};
    if (times.inner_done.size() >= 2) offsets[0] = times.inner_done[1] - last_beat;
    if (times.inner_start.size() >= 2) offsets[5] = times.inner_start[1] - last_beat;
    if (times.outer_done.size() >= 2) begin
      offsets[1] = times.outer_done[0] - last_beat;
      offsets[2] = times.outer_done[1] - last_beat;
    end
    if (times.outer_start.size() >= 2) begin
      offsets[3] = times.outer_start[0] - last_beat;
      offsets[4] = times.outer_start[1] - last_beat;
    end
  endfunction

  task automatic wait_bound(input int seq, input string what);
    longint unsigned start;
    start = cycle;
    while (!apz_binding_pkg::bound_cycle.exists(seq) && cycle - start < 100_000) @(negedge clk);
    check(apz_binding_pkg::bound_cycle.exists(seq), $sformatf("%s: codeword not bound", what));
  endtask

  task automatic test_stop_at_pass(input int mode);
    localparam int LIMIT = 2;
    localparam int FIRST_CASE = 4;
    localparam logic [11:0] REG_WDOG_LIMIT = 12'h044;
    localparam logic [31:0] WDOG_RESET = 32'h0004_0000;
    stop_case_t      cases[$];
    top_frame        frames[$];
    top_record       list  [$];
    job_t            jobs  [$];
    longint unsigned offsets[2][TIMES];
    int unsigned     flag;
    int unsigned     stopped;
    logic     [31:0] data;
    u_watchdog.set_limit(400_000);
    flag = (mode == STOP_ABORT) ? FLAG_ABORTED : FLAG_WATCHDOG;

    // the expiry cycle against the end of the pass, with the outcome the specification gives
    if (mode == STOP_ABORT || mode == STOP_WDOG_NOW) begin
      cases.push_back(stop_case(PASS_OUTER, LIMIT, 0, LIMIT, 0, 1, "expiry in the end of the last outer pass"));
      cases.push_back(stop_case(PASS_OUTER, LIMIT, -1, LIMIT, 1, 1, "expiry one cycle before the end of the last outer pass"));
      cases.push_back(stop_case(PASS_OUTER, LIMIT, -2, LIMIT - 1, 1, 0, "expiry two cycles before the end of the last outer pass"));
      cases.push_back(stop_case(PASS_OUTER, 1, 0, 1, 1, 1, "expiry in the end of the first outer pass"));
      cases.push_back(stop_case(PASS_OUTER, 1, -1, 1, 1, 1, "expiry one cycle before the end of the first outer pass"));
      cases.push_back(stop_case(PASS_OUTER, 1, -2, 0, 1, 0, "expiry two cycles before the end of the first outer pass"));
      cases.push_back(stop_case(PASS_INNER, 2, 0, 1, 1, EITHER, "expiry in the end of the second inner pass"));
      cases.push_back(stop_case(PASS_INNER, 2, -1, 1, 1, EITHER, "expiry one cycle before the end of the second inner pass"));
    end else if (mode == STOP_WDOG_BOUND) begin
      cases.push_back(stop_case(PASS_OUTER, 1, -1, 1, 1, 1, "limit from the binding to one cycle before the end of the first outer pass"));
      cases.push_back(stop_case(PASS_OUTER, 1, -2, 0, 1, 0, "limit from the binding to two cycles before the end of the first outer pass"));
      cases.push_back(stop_case(PASS_OUTER, LIMIT, 0, LIMIT, 0, 1, "limit from the binding to the end of the last outer pass"));
      cases.push_back(stop_case(PASS_OUTER, LIMIT, 20, LIMIT, 0, 1, "limit of 1 written after the decode ended"));
    end else begin
      cases.push_back(stop_case(PASS_OUTER, LIMIT, -1, LIMIT, 1, 1, "limit passed while 0, written again one cycle before the expiry at the end of the last outer pass"));
      cases.push_back(stop_case(PASS_OUTER, LIMIT, 0, LIMIT, 0, 1, "limit passed while 0, written again in the cycle before the end of the last outer pass"));
    end

    jobs.push_back(make_job(8'h20, LIMIT, 0, 16, 40, 2));
    jobs.push_back(jobs[0]);
    for (int i = 2; i < FIRST_CASE + cases.size(); i++)
      jobs.push_back(make_job(8'(8'h20 + i), LIMIT, 0, 16, 40, 1));
    for (int i = 0; i < FIRST_CASE + cases.size(); i++) begin
      frames.push_back(new_frame(seed * 100 + i, 0, 0));
      frames[i].decode(jobs[i]);
      check(frames[i].iters == LIMIT && frames[i].crc, "input: clean frame not decoded to the limit with a passing CRC");
    end
    axi_random(100, 0, 0);
    u_slot_source.gap_percent = 0;
    setup_ring(16);
    reg_write(REG_IRQ_STATUS, 32'h1FFF);
    reg_write(REG_CTRL, CTRL_ENABLE);
    plan_frame_ends(frames, 0, frames.size());

    // two frames to lock, then two codewords alone that give the pass times
    push_job(jobs[0]);
    feed_frame(frames[0].h);
    feed_frame(frames[1].h);
    feed_on = 1'b1;
    wait_records(2, 100_000, "lock");
    for (int seq = 2; seq < FIRST_CASE; seq++) begin
      push_job(jobs[seq]);
      feed_frame(frames[seq].h);
      wait_records(seq + 1, 100_000, "calibration");
      wait_cycles(200);
      pass_offsets(seq, frame_end_cycle[seq], offsets[seq-2]);
    end
    $display("calibration: inner pass 2 ends %0d cycles after the last beat, outer passes start %0d and %0d and end %0d and %0d",
             offsets[1][0], offsets[1][3], offsets[1][4], offsets[1][1], offsets[1][2]);
    for (int t = 0; t < TIMES; t++)
      check(offsets[0][t] == offsets[1][t] && offsets[1][t] != 0, $sformatf(
            "testbench: pass time %0d of the calibration codewords: %0d and %0d", t, offsets[0][t],
            offsets[1][t]));

    for (int i = 0; i < cases.size(); i++) begin
      int              seq;
      longint unsigned end_cycle;
      longint unsigned start_cycle;
      longint unsigned expiry;
      longint unsigned bound;
      stop_case_t      c;
      pass_times       times;
      c = cases[i];
      seq = FIRST_CASE + i;
      if (invert && i == 1) begin
        cases[i].flagged = !cases[i].flagged;
        c = cases[i];
      end
      if (mode == STOP_WDOG_ZERO) reg_write(REG_WDOG_LIMIT, ZERO_LIMIT);
      push_job(jobs[seq]);
      feed_frame(frames[seq].h);
      wait_frame_end(seq);
      end_cycle = frame_end_cycle[seq] + ((c.kind == PASS_INNER) ? offsets[1][0] :
                                          (c.pass == 1) ? offsets[1][1] : offsets[1][2]);
      start_cycle = frame_end_cycle[seq] + ((c.pass == 1) ? offsets[1][3] : offsets[1][4]);
      expiry = end_cycle + longint'(c.expiry);

      case (mode)
        STOP_ABORT: begin
          collide_write_at(REG_JOB_CMD, JOB_CMD_ABORT | 32'(jobs[seq].id) << 8, expiry - 1, c.what);
          collide_settle(c.what);
        end
        STOP_WDOG_NOW: begin
          collide_write_at(REG_WDOG_LIMIT, 1, expiry - 1, c.what);
          collide_settle(c.what);
          reg_write(REG_WDOG_LIMIT, WDOG_RESET);
        end
        STOP_WDOG_BOUND: begin
          wait_bound(seq, c.what);
          bound = apz_binding_pkg::bound_cycle[seq];
          if (c.expiry > 0) begin
            collide_write_at(REG_WDOG_LIMIT, 1, expiry - 1, c.what);
          end else begin
            $display("%s: bound in cycle %0d, limit %0d", c.what, bound, expiry - bound - 1);
            collide_write_at(REG_WDOG_LIMIT, 32'(expiry - bound - 1), cycle + 5, c.what);
          end
          collide_settle(c.what);
        end
        default: begin
          wait_bound(seq, c.what);
          bound = apz_binding_pkg::bound_cycle[seq];
          reg_write(REG_WDOG_LIMIT, 0);
          wait_cycles(2);
          check(cycle < bound + ZERO_LIMIT, $sformatf("testbench: %s: limit cleared too late", c.what));
          collide_write_at(REG_WDOG_LIMIT, ZERO_LIMIT, expiry - 1, c.what);
          collide_settle(c.what);
        end
      endcase
      wait_records(seq + 1, 100_000, c.what);
      if (mode != STOP_ABORT) reg_write(REG_WDOG_LIMIT, WDOG_RESET);
      wait_cycles(200);

      // the pass was placed where the calibration put it
      times = passes_of(seq);
      if (c.kind == PASS_INNER) begin
        start_cycle = frame_end_cycle[seq] + offsets[1][5];
        check(times.inner_start.size() >= c.pass && times.inner_start[c.pass-1] == start_cycle,
              $sformatf("testbench: %s: inner pass %0d not starting in cycle %0d", c.what, c.pass,
                        start_cycle));
        if (c.expiry >= 0)
          check(times.inner_done.size() >= c.pass && times.inner_done[c.pass-1] == end_cycle,
                $sformatf("testbench: %s: inner pass %0d not ending in cycle %0d", c.what, c.pass,
                          end_cycle));
      end else begin
        check(times.outer_start.size() >= c.pass && times.outer_start[c.pass-1] == start_cycle,
              $sformatf("testbench: %s: outer pass %0d not starting in cycle %0d", c.what, c.pass,
                        start_cycle));
        if (c.expiry >= -1)
          check(times.outer_done.size() >= c.pass && times.outer_done[c.pass-1] == end_cycle,
                $sformatf("testbench: %s: outer pass %0d not ending in cycle %0d", c.what, c.pass,
                          end_cycle));
      end
      $display("%s: expiry in cycle %0d, pass end in cycle %0d", c.what, expiry, end_cycle);
    end

    check_sequence(0, 0, frames.size(), list);
    stopped = 0;
    if (list.size() == frames.size()) begin
      foreach (list[i]) begin
        if (i < FIRST_CASE) begin
          check_decoded(list[i], frames[i], jobs[i], i, $sformatf("seq %0d", i));
        end else begin
          check_stop_record(list[i], frames[i], jobs[i], i, flag, cases[i-FIRST_CASE]);
          if (cases[i-FIRST_CASE].flagged) stopped++;
        end
      end
    end
    if (mode != STOP_ABORT) reg_check(REG_CNT_WDOG_CW, 32'hFFFF_FFFF, stopped, "CNT_WDOG");
    reg_read(REG_CNT_FAILED_CW, data);
    check_eq(data, stopped, "CNT_FAILED");
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, "CNT_DROP_CW");
    free_frames(frames);
  endtask

  // CTRL.ENABLE set with its access phase two cycles before, one cycle before and in the commit
  // cycle of a codeword in LOCK. Only the first is accepted, and the codeword behind each of the
  // others is the next one accepted.
  task automatic test_enable_set();
    localparam int FRAMES = 14;
    int          placed[3] = '{6, 8, 10};
    int          ahead[3] = '{2, 1, 0};
    int          accepted[$];
    top_frame    frames[$];
    top_record   list  [$];
    job_t        job;
    int          period;
    int unsigned latency;
    int unsigned expected_seq;
    u_watchdog.set_limit(300_000);
    period = frame_beats(MODE_M16);

    job = make_job(8'hC9, 3, 1, 16, 40, 0);
    for (int i = 0; i < FRAMES; i++) frames.push_back(new_frame(seed * 100 + i, 0, 0));
    axi_random(100, 0, 0);
    u_slot_source.gap_percent = 0;
    setup_ring(16);
    push_job(job);
    reg_write(REG_IRQ_STATUS, 32'h1FFF);
    reg_write(REG_CTRL, CTRL_ENABLE);
    foreach (frames[i]) feed_frame(frames[i].h);
    plan_frame_ends(frames, 0, FRAMES);
    feed_on = 1'b1;

    rules_commit_low = -1_000_000;
    rules_commit_high = 1_000_000;
    for (int k = 2; k < 5; k++) rules_measure_commit(k, k - 2);
    $display("commit %0d to %0d cycles after the first beat", rules_commit_low, rules_commit_high);
    check_eq(rules_commit_high, rules_commit_low, "commit cycle not found exactly or not the same for every codeword");
    check_eq(rules_commit_low, marker_beats(MODE_M16) + 4,
             "commit cycle against the first beat after the marker");
    latency = rules_commit_low;

    // cleared after the commit of the frame ahead, set next to the commit of the placed frame
    expected_seq = placed[0];
    for (int p = 0; p < 3; p++) begin
      int    frame;
      string what;
      frame = placed[p];
      what = $sformatf("enable set %0d cycles before the commit of frame %0d", ahead[p], frame);
      wait_frame_end(frame - 2);
      wait_cycles(period / 2);
      reg_write(REG_CTRL, 0);
      rules_ctrl_at(frame_end_cycle[frame-2] + 1 + period + latency - ahead[p], CTRL_ENABLE);
      wait_frame_end(frame - 1);
      check_eq(frame_end_cycle[frame-1] + 1 + latency - ahead[p], rules_ctrl_access,
               $sformatf("testbench: %s: access phase", what));
      wait_cycles(period / 2);
      if ((ahead[p] == 2) != invert) expected_seq++;
      reg_check(REG_NEXT_SEQ, 32'hFFFF, expected_seq, $sformatf("%s: NEXT_SEQ", what));
      wait_frame_end(frame);
      wait_cycles(period / 2);
      expected_seq++;
      reg_check(REG_NEXT_SEQ, 32'hFFFF, expected_seq, $sformatf("%s: NEXT_SEQ after the next frame", what));
    end

    fork
      ring_consumer();
    join_none
    start_consumer();
    feed_wait_empty(5 * period);
    for (int i = 0; i < FRAMES; i++) if (i != placed[1] && i != placed[2]) accepted.push_back(i);
    wait_records(accepted.size(), 100_000, "enable-set");
    wait_cycles(1_000);
    consumer_stop();
    check_sequence(0, 0, accepted.size(), list);
    if (list.size() == accepted.size())
      foreach (list[i])
        check_decoded(list[i], frames[accepted[i]], job, i, $sformatf("seq %0d (frame %0d)", i, accepted[i]));
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, "CNT_DROP_CW");
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 1, "CNT_LOCK");
    free_frames(frames);
  endtask

  // CTRL.LOOPBACK switched next to the commit of a provisional codeword. Sync is restarted on the
  // slot input between groups of three frames, by a switch to the loopback and back with the
  // input idle, so that the first frame of every group is provisional and commits at the marker
  // of the second. The commit cycle is measured on three groups, and the switch is then placed
  // in it and two and three cycles before it.
  localparam int unsigned FLAG_SYNC_LOST = 7;

  task automatic loopback_restart(input string what);
    feed_wait_empty(100_000);
    wait_cycles(200);
    set_ctrl(1'b1, 1'b1);
    wait_cycles(20);
    set_ctrl(1'b1, 1'b0);
    wait_cycles(200);
    reg_check(REG_STATUS, 32'h3, SYNC_SEARCH, $sformatf("%s: STATUS.SYNC after the restart", what));
  endtask

  task automatic test_loopback_commit();
    localparam int GROUPS = 7;
    localparam int FRAMES = 3 * GROUPS;
    int              ahead[3] = '{0, 2, 3};
    int              expected_taken[3] = '{2, 1, 0};
    int              frame_of_seq[$];
    bit              lost_of_seq[$];
    top_frame        frames[$];
    top_record       list  [$];
    job_t            job;
    int unsigned     latency;
    logic     [31:0] data;
    logic     [31:0] seq_before;
    u_watchdog.set_limit(400_000);

    job = make_job(8'hCB, 3, 1, 16, 40, 0);
    for (int i = 0; i < FRAMES; i++) frames.push_back(new_frame(seed * 100 + i, 0, 0));
    axi_random(100, 0, 0);
    u_slot_source.gap_percent = 0;
    setup_ring(16);
    push_job(job);
    reg_write(REG_IRQ_STATUS, 32'h1FFF);
    reg_write(REG_CTRL, CTRL_ENABLE);
    fork
      ring_consumer();
    join_none
    start_consumer();
    plan_frame_ends(frames, 0, FRAMES);
    feed_on = 1'b1;

    // the commit of the provisional codeword from three read phases
    rules_commit_low = -1_000_000;
    rules_commit_high = 1_000_000;
    for (int g = 0; g < 3; g++) begin
      for (int i = 3 * g; i < 3 * g + 3; i++) feed_frame(frames[i].h);
      consumer_stop();
      rules_measure_commit(3 * g + 1, g);
      start_consumer();
      for (int i = 3 * g; i < 3 * g + 3; i++) begin
        frame_of_seq.push_back(i);
        lost_of_seq.push_back(1'b0);
      end
      loopback_restart($sformatf("group %0d", g));
    end
    $display("provisional commit %0d to %0d cycles after the first beat of the next frame",
             rules_commit_low, rules_commit_high);
    check_eq(rules_commit_high, rules_commit_low, "provisional commit cycle not found exactly or not the same for every group");
    check_eq(rules_commit_low, marker_beats(MODE_M16) + 3,
             "provisional commit cycle against the last beat of the next marker");
    latency = rules_commit_low;
    reg_check(REG_NEXT_SEQ, 32'hFFFF, 9, "NEXT_SEQ after the measured groups");

    // the switch placed against the commit of the first frame of a group
    for (int p = 0; p < 3; p++) begin
      int              first;
      longint unsigned commit;
      int              taken;
      string           what;
      first = 3 * (p + 3);
      what = $sformatf("loopback switched %0d cycles before the provisional commit of frame %0d",
                       ahead[p], first);
      reg_read(REG_NEXT_SEQ, seq_before);
      consumer_stop();
      reg_write(REG_IRQ_STATUS, 32'h1FFF);
      for (int i = first; i < first + 3; i++) feed_frame(frames[i].h);
      wait_frame_end(first);
      commit = frame_end_cycle[first] + 1 + latency;
      loopback_on = 1'b1;
      rules_ctrl_at(commit - ahead[p], CTRL_ENABLE | CTRL_LOOPBACK);
      start_consumer();
      feed_wait_empty(100_000);
      wait_cycles(200);
      reg_check(REG_STATUS, 32'h3, SYNC_SEARCH, $sformatf("%s: STATUS.SYNC", what));
      reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_LOSS), 0, $sformatf("%s: IRQ_STATUS.LOSS", what));
      reg_read(REG_NEXT_SEQ, data);
      taken = int'(data[15:0]) - int'(seq_before[15:0]);
      $display("%s: %0d codewords accepted", what, taken);
      check_eq(taken, invert && ahead[p] >= 3 ? 1 : expected_taken[p], $sformatf("%s: codewords accepted", what));
      for (int i = 0; i < taken; i++) begin
        frame_of_seq.push_back(first + i);
        lost_of_seq.push_back(i != 0);
      end
      set_ctrl(1'b1, 1'b0);
      wait_cycles(200);
    end

    // a last group on the slot input
    for (int i = FRAMES - 3; i < FRAMES; i++) begin
      feed_frame(frames[i].h);
      frame_of_seq.push_back(i);
      lost_of_seq.push_back(1'b0);
    end
    feed_wait_empty(100_000);
    wait_records(frame_of_seq.size(), 100_000, "loopback-commit");
    wait_cycles(1_000);
    consumer_stop();
    check_sequence(0, 0, frame_of_seq.size(), list);
    if (list.size() == frame_of_seq.size()) begin
      foreach (list[i]) begin
        string what;
        what = $sformatf("seq %0d (frame %0d)", i, frame_of_seq[i]);
        if (lost_of_seq[i])
          check(list[i].flags() == 32'(1 << FLAG_SYNC_LOST) && list[i].iters() == 0, $sformatf(
                "%s: filling at the switch, FLAGS 0x%03h ITERS %0d, expected SYNC_LOST alone", what,
                list[i].flags(), list[i].iters()));
        else check_decoded(list[i], frames[frame_of_seq[i]], job, i, what);
      end
    end
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, "CNT_DROP_CW");
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 0, "CNT_LOCK_LOSS");
    free_frames(frames);
  endtask

  // JOB_CMD with FLUSH and PUSH next to the commit of a provisional codeword. Sync is restarted
  // between groups of three frames as in test_loopback_commit, and the write ends an unbounded job
  // and queues the next, with acceptance off for at least the cycle after its access phase. In the
  // commit cycle the codeword is kept by the flushed job. From one cycle earlier on, the head job's
  // descriptor falls while the codeword waits, so it is discarded, even where the new job is
  // already at the head in the commit cycle. The earliest writes must reach that case, which shows
  // as the codeword behind being accepted.
  localparam int unsigned FLUSH_GAP_LONG = 16;

  // whether the codeword behind the provisional one is accepted, for a write placed ahead cycles
  // before the commit and a gap of the given length between the jobs. Its first beat is checked
  // in the commit cycle and it commits three cycles later.
  function automatic bit flush_behind_taken(input int ahead, input int unsigned gap);
    if (ahead == 0) return gap <= 2;
    return ahead > int'(gap);
  endfunction

  // noisy frames with erasure bursts and a clean marker, so that SCALE and ERASE both show in the
  // decode. Each new draw is a little weaker, because the higher scales of the later jobs let more
  // frames pass, which then decode alike.
  localparam int FLUSH_KS = 1300;
  localparam int FLUSH_KS_STEP = 20;
  localparam int FLUSH_KB = 10;
  localparam int FLUSH_BURST_PPM = 3000;
  localparam int FLUSH_BURST_SLOTS = 16;
  localparam int FLUSH_DRAWS = 24;

  function automatic bit flush_decode_alike(input top_frame frame, input job_t first_job,
                                            input job_t second_job);
    int         iters;
    bit         crc;
    logic [7:0] decided[];
    frame.decode(first_job);
    iters = frame.iters;
    crc = frame.crc;
    decided = frame.decided;
    frame.decode(second_job);
    frame.decoded = 1'b0;
    return frame.iters == iters && frame.crc == crc && bytes_differing(frame.decided, decided) == 0;
  endfunction

  function automatic job_t flush_other_llr(input job_t own, input job_t other, input bit scale,
                                           input bit erase);
    job_t job;
    job = own;
    if (scale) job.scale = other.scale;
    if (erase) job.erase = other.erase;
    return job;
  endfunction

  // a frame whose decode under its own job changes with the other job's SCALE alone and with its
  // ERASE alone, checked on the model before the frame is used
  function automatic top_frame flush_frame(input int index, input job_t own, input job_t other);
    top_frame frame;
    bit       apart;
    int       frame_seed;
    int       ks;
    for (int t = 0; t < FLUSH_DRAWS; t++) begin
      frame_seed = int'(seed) * 100 + index + 1000 * t;
      ks = FLUSH_KS - FLUSH_KS_STEP * t;
      frame = new_frame(frame_seed, 0, 0);
      apz_m_channel(frame.h, frame_seed * 7 + 3, ks, FLUSH_KB, FLUSH_BURST_PPM, FLUSH_BURST_SLOTS);
      clean_marker(frame.h);
      apart = !flush_decode_alike(frame, own, flush_other_llr(own, other, 1'b1, 1'b0)) &&
          !flush_decode_alike(frame, own, flush_other_llr(own, other, 1'b0, 1'b1));
      if (apart || t == FLUSH_DRAWS - 1) break;
      apz_m_free(frame.h);
    end
    check(apart, $sformatf(
          "input: frame %0d decodes alike under the SCALE or the ERASE of jobs 0x%02h and 0x%02h in %0d draws",
          index, own.id, other.id, FLUSH_DRAWS));
    frame.decode(own);
    $display("frame %0d (seed %0d, Ks %0d milli): job 0x%02h %0d iterations crc %0b, apart from the SCALE and ERASE of 0x%02h",
             index, frame_seed, ks, own.id, frame.iters, frame.crc, other.id);
    return frame;
  endfunction

  // whether a record holds the model's ITERS and decisions of its frame under a job
  function automatic bit flush_record_alike(input top_record rec, input top_frame frame,
                                            input job_t job);
    bit alike;
    frame.decode(job);
    alike = rec.iters() == frame.iters && bytes_differing(rec.data, frame.decided) == 0;
    frame.decoded = 1'b0;
    return alike;
  endfunction

  task automatic test_flush_provisional();
    localparam int CASES = 7;
    localparam int GROUPS = CASES + 1;
    localparam int FRAMES = 3 * GROUPS;
    int              ahead[CASES] = '{0, 1, 2, 3, 4, 6, FLUSH_GAP_LONG};
    bit              behind[CASES];
    int              frame_of_seq[$];
    int              job_of_seq[$];
    int              other_of_seq[$];
    top_frame        frames[$];
    top_record       list  [$];
    job_t            jobs  [GROUPS];
    int unsigned     latency;
    int unsigned     gap_low;
    int unsigned     gap_high;
    int              reached;
    logic     [31:0] data;
    logic     [31:0] seq_before;
    u_watchdog.set_limit(100_000 * GROUPS);

    // every job without a count, each with its own settings in the record
    for (int k = 0; k < GROUPS; k++)
      jobs[k] = make_job(8'(8'hD0 + k), 2 + k % 3, 1, 16 + 4 * k, 40 - 2 * k, 0);

    // clean frames for the first group, then each group's frames apart under its two jobs
    for (int i = 0; i < 3; i++) frames.push_back(new_frame(seed * 100 + i, 0, 0));
    for (int p = 0; p < CASES; p++) begin
      frames.push_back(flush_frame(3 * (p + 1), jobs[p], jobs[p+1]));
      for (int i = 1; i < 3; i++) frames.push_back(flush_frame(3 * (p + 1) + i, jobs[p+1], jobs[p]));
    end
    axi_random(100, 0, 0);
    u_slot_source.gap_percent = 0;
    setup_ring(16);
    push_job(jobs[0]);
    reg_write(REG_IRQ_STATUS, 32'h1FFF);
    reg_write(REG_CTRL, CTRL_ENABLE);
    fork
      ring_consumer();
    join_none
    plan_frame_ends(frames, 0, FRAMES);
    feed_on = 1'b1;

    // a first group, and the provisional commit against the last beat of the next marker
    for (int i = 0; i < 3; i++) begin
      feed_frame(frames[i].h);
      frame_of_seq.push_back(i);
      job_of_seq.push_back(0);
      other_of_seq.push_back(0);
    end
    rules_commit_low = -1_000_000;
    rules_commit_high = 1_000_000;
    rules_measure_commit(1, 0);
    latency = marker_beats(MODE_M16) + 3;
    check(rules_commit_low <= int'(latency) && rules_commit_high >= int'(latency), $sformatf(
          "provisional commit %0d to %0d cycles after the first beat of the next frame, expected %0d",
          rules_commit_low, rules_commit_high, latency));
    start_consumer();
    loopback_restart("group 0");

    // the write placed against the commit of the first frame of a group
    for (int p = 0; p < CASES; p++) begin
      int              first;
      longint unsigned commit;
      int              taken;
      int              kept;
      int              accepted;
      bit              kept_expected;
      string           what;
      first = 3 * (p + 1);
      if (ahead[p] == 0) what = "FLUSH and PUSH in the commit cycle";
      else if (ahead[p] == 1) what = "FLUSH and PUSH one cycle before the commit";
      else what = $sformatf("FLUSH and PUSH %0d cycles before the commit", ahead[p]);
      what = $sformatf("%s of the provisional codeword of frame %0d", what, first);

      // the earlier groups are drained first, because a discarded provisional codeword frees its
      // buffer only some cycles after the discard and the codeword behind must still find one
      wait_records(frame_of_seq.size(), 100_000, what);
      consumer_stop();
      collide_stage(jobs[p+1]);
      reg_write(REG_IRQ_STATUS, 32'h1FFF);
      reg_read(REG_NEXT_SEQ, seq_before);
      for (int i = first; i < first + 3; i++) feed_frame(frames[i].h);
      wait_frame_end(first);
      commit = frame_end_cycle[first] + 1 + latency;
      collide_write_at(REG_JOB_CMD, JOB_CMD_FLUSH | CMD_PUSH, commit - ahead[p], what);
      collide_settle(what);
      check_eq(collide_slverr, 0, $sformatf("%s: PSLVERR", what));
      start_consumer();
      feed_wait_empty(100_000);
      wait_cycles(200);

      // the flushed job keeps the codeword only when the write meets its commit
      reg_check(REG_JOB_STATUS, 32'h07FF_FF03, collide_job_status(1, jobs[p+1].id, jobs[p].id,
                END_BY_FLUSH), $sformatf("%s: JOB_STATUS", what));
      reg_check(REG_IRQ_STATUS, 32'((1 << IRQ_JOB_REJECT) | (1 << IRQ_JOB_END)), 32'(1 << IRQ_JOB_END),
                $sformatf("%s: IRQ_STATUS.JOB_END and JOB_REJECT", what));
      reg_check(REG_STATUS, 32'h3, SYNC_LOCK, $sformatf("%s: STATUS.SYNC", what));
      reg_read(REG_NEXT_SEQ, data);
      taken = int'(data[15:0]) - int'(seq_before[15:0]);
      reg_read(REG_JOB_ACCEPTED, data);
      accepted = int'(data);
      kept = taken - accepted;
      kept_expected = ahead[p] == 0 || (invert && ahead[p] == 1);
      $display("%s: %0d codewords accepted, %0d by the flushed job and %0d by the new one", what,
               taken, kept, accepted);
      check_eq(kept, int'(kept_expected), $sformatf("%s: provisional codeword kept by the flushed job",
                                                    what));
      check(accepted == 1 || accepted == 2, $sformatf(
            "%s: %0d codewords accepted by the new job, expected the last one or two of the group",
            what, accepted));
      behind[p] = accepted == 2;
      if (ahead[p] == 1)
        check(!behind[p], $sformatf("%s: codeword behind it accepted, its first beat checked in the gap",
                                    what));

      // records: the flushed job's codeword first, then the last of the group for the new job
      for (int i = 0; i < kept && i < 3; i++) begin
        frame_of_seq.push_back(first + i);
        job_of_seq.push_back(p);
        other_of_seq.push_back(p + 1);
      end
      for (int i = 3 - accepted; i < 3; i++) begin
        if (i < 0) continue;
        frame_of_seq.push_back(first + i);
        job_of_seq.push_back(p + 1);
        other_of_seq.push_back(p);
      end
      loopback_restart($sformatf("group %0d", p + 1));
    end

    // the codewords behind the provisional ones against one gap between the jobs
    gap_low = 0;
    gap_high = 0;
    for (int unsigned gap = 1; gap <= FLUSH_GAP_LONG; gap++) begin
      bit agrees;
      agrees = 1'b1;
      foreach (ahead[p]) if (flush_behind_taken(ahead[p], gap) != behind[p]) agrees = 1'b0;
      if (agrees) begin
        if (gap_low == 0) gap_low = gap;
        gap_high = gap;
      end
    end
    check(gap_low != 0, $sformatf(
          "codewords behind the provisional ones taken %p, which no single gap between the jobs gives",
          behind));
    if (gap_low != 0)
      $display("codewords behind the provisional ones taken %p, as with acceptance off for %0d to %0d%s cycles between the jobs",
               behind, gap_low, gap_high, gap_high == FLUSH_GAP_LONG ? " or more" : "");

    // the new job at the head in the commit cycle, shown by the codeword behind
    reached = 0;
    foreach (ahead[p]) begin
      if (ahead[p] == 0 || !behind[p]) continue;
      $display("FLUSH and PUSH %0d cycles before the commit of frame %0d: new job 0x%02h at the head in the commit cycle",
               ahead[p], 3 * (p + 1), jobs[p+1].id);
      reached++;
    end
    check(reached > 0, $sformatf(
          "no write up to %0d cycles before the commit had the new job at the head in the commit cycle",
          FLUSH_GAP_LONG));

    wait_records(frame_of_seq.size(), 100_000, "flush-provisional");
    wait_cycles(1_000);
    consumer_stop();
    check_sequence(0, 0, frame_of_seq.size(), list);
    if (list.size() == frame_of_seq.size()) begin
      foreach (list[i]) begin
        top_frame frame;
        job_t     own;
        job_t     other;
        string    what;
        frame = frames[frame_of_seq[i]];
        own = jobs[job_of_seq[i]];
        other = jobs[other_of_seq[i]];
        what = $sformatf("seq %0d (frame %0d, job 0x%02h)", i, frame_of_seq[i], own.id);
        if (job_of_seq[i] != other_of_seq[i] && !flush_record_alike(list[i], frame, own)) begin
          if (flush_record_alike(list[i], frame, flush_other_llr(own, other, 1'b1, 1'b0)))
            $display("%s: decoded as with the SCALE of job 0x%02h", what, other.id);
          if (flush_record_alike(list[i], frame, flush_other_llr(own, other, 1'b0, 1'b1)))
            $display("%s: decoded as with the ERASE of job 0x%02h", what, other.id);
        end
        check_decoded(list[i], frame, own, i, what);
      end
    end
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, "CNT_DROP_CW");
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, GROUPS, "CNT_LOCK");
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 0, "CNT_LOCK_LOSS");
    free_frames(frames);
  endtask

  // BRESP_TIMEOUT written in the cycle in which the last W beat of a status burst is accepted, and
  // one cycle earlier. The beats are let through one at a time and the burst's response is
  // withheld. The earlier write holds the burst to the new limit, so a response after the old one
  // is in time. The write in the cycle of the beat holds it to the old limit, which a write of 0
  // suspends and a nonzero write brings back, so the timeout follows at once.
  localparam logic [11:0] REG_RESPONSE_LIMIT = 12'h048;

  // lets one write beat through, accepted in the second cycle from now
  task automatic pass_one_beat();
    u_memory.w_stall = 1'b0;
    @(negedge clk);
    u_memory.w_stall = 1'b1;
    @(negedge clk);
  endtask

  task automatic bresp_status_burst(input int record, input int unsigned old_limit,
                                    input int unsigned new_limit, input int placement,
                                    output longint unsigned last_beat);
    int unsigned     burst_no;
    longint unsigned start;
    longint unsigned target;
    string           what;
    what = $sformatf("record %0d, BRESP_TIMEOUT written %0d cycles from the last beat", record,
                     placement);
    // frame bursts of the record pass, then the status burst's beats are held
    wait_records(record, 100_000, what);
    burst_no = u_memory.bursts.size() + 4;
    u_memory.drop_response(burst_no);
    start = cycle;
    while (!(u_memory.bursts.size() == burst_no &&
             u_memory.bursts[burst_no-1].last_w_cycle != NO_CYCLE) && cycle - start < 100_000)
      @(negedge clk);
    u_memory.w_stall = 1'b1;
    while (!(u_memory.bursts.size() > burst_no && wvalid) && cycle - start < 100_000) @(negedge clk);
    check(u_memory.bursts.size() > burst_no && (u_memory.bursts[burst_no].addr & 64'h7FF) == STATUS_OFFSET,
          $sformatf("testbench: %s: status burst not raised", what));
    pass_one_beat();
    wait_cycles(4);
    @(negedge clk);
    check(wvalid, $sformatf("testbench: %s: last beat not offered", what));

    // the write and the last beat
    target = cycle + 10;
    collide_write_at(REG_RESPONSE_LIMIT, new_limit, target + longint'(placement), what);
    while (cycle + 2 < target) @(negedge clk);
    pass_one_beat();
    collide_settle(what);
    last_beat = u_memory.bursts[burst_no].last_w_cycle;
    check_eq(last_beat, target, $sformatf("testbench: %s: cycle of the last beat", what));
    u_memory.w_stall = 1'b0;
    $display("%s: last beat in cycle %0d, write in cycle %0d", what, last_beat, collide_access);
  endtask

  task automatic test_bresp_write();
    localparam int unsigned OLD_LIMIT = 300;
    localparam int unsigned NEW_LIMIT = 3_000;
    localparam int unsigned FRAMES = 4;
    top_frame        frames[$];
    top_record       list  [$];
    job_t            job;
    longint unsigned last_beat;
    logic     [31:0] data;
    u_watchdog.set_limit(300_000);

    job = make_job(8'hCD, 3, 1, 16, 40, 0);
    for (int i = 0; i < FRAMES; i++) frames.push_back(new_frame(seed * 100 + i, 0, 0));
    axi_random(100, 100, 0);
    u_slot_source.gap_percent = 0;
    setup_ring(16);
    reg_write(REG_RESPONSE_LIMIT, OLD_LIMIT);
    push_job(job);
    reg_write(REG_IRQ_STATUS, 32'h1FFF);
    reg_write(REG_CTRL, CTRL_ENABLE);
    foreach (frames[i]) feed_frame(frames[i].h);
    feed_on = 1'b1;

    // one cycle before the last beat: the new limit, and a response after the old one is in time
    bresp_status_burst(1, OLD_LIMIT, NEW_LIMIT, -1, last_beat);
    while (cycle < last_beat + OLD_LIMIT + 300) @(posedge clk);
    reg_check(REG_CNT_BRESP_LATE, 32'hFFFF_FFFF, invert ? 1 : 0, "CNT_BRESP_TIMEOUT past the old limit, held to the new one");
    u_memory.release_dropped();
    wait_records(2, 20_000, "record held to the new limit");
    reg_check(REG_STATUS, 32'(1 << STATUS_HALTED), 0, "STATUS.HALTED after a response within the new limit");
    reg_write(REG_RESPONSE_LIMIT, OLD_LIMIT);

    // in the cycle of the last beat: the old limit, suspended by 0 and brought back
    bresp_status_burst(2, OLD_LIMIT, NEW_LIMIT, 0, last_beat);
    while (cycle < last_beat + 100) @(posedge clk);
    reg_write(REG_RESPONSE_LIMIT, 0);
    while (cycle < last_beat + OLD_LIMIT + 300) @(posedge clk);
    reg_check(REG_CNT_BRESP_LATE, 32'hFFFF_FFFF, 0, "CNT_BRESP_TIMEOUT past the old limit with the register at 0");
    reg_check(REG_STATUS, 32'(1 << STATUS_HALTED), 0, "STATUS.HALTED with the register at 0");
    reg_write(REG_RESPONSE_LIMIT, OLD_LIMIT);
    wait_cycles(20);
    reg_check(REG_CNT_BRESP_LATE, 32'hFFFF_FFFF, 1, "CNT_BRESP_TIMEOUT once the old limit is written again");
    reg_check(REG_STATUS, 32'(1 << STATUS_HALTED), 32'(1 << STATUS_HALTED), "STATUS.HALTED after the timeout");
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_RESPONSE_TIMEOUT), 32'(1 << IRQ_RESPONSE_TIMEOUT), "IRQ_STATUS.TIMEOUT");

    check_sequence(0, 0, 2, list);
    if (list.size() == 2) foreach (list[i]) check_decoded(list[i], frames[i], job, i, $sformatf("seq %0d", i));
    reg_read(REG_CNT_AXI_ERROR, data);
    check_eq(data, 0, "CNT_AXI_ERR");
    feed_wait_empty(100_000);
    free_frames(frames);
  endtask
