  // access phase of one write placed at a cycle, and the datapath reset around it
  longint unsigned collide_access = 0;
  longint unsigned collide_release = 0;
  logic     [11:0] collide_addr = '0;
  bit              collide_watch = 1'b0;
  bit              collide_after = 1'b0;
  logic            collide_slverr = 1'b0;
  logic            collide_ready_access = 1'b0;
  logic            collide_ready_next = 1'b0;
  logic            collide_ready_prev = 1'b1;

  always @(posedge clk) begin
    if (rst_n) begin
      if (collide_after) begin
        collide_ready_next = slot_tready;
        collide_after = 1'b0;
      end
      if (collide_watch && psel && penable && pready && pwrite && paddr == collide_addr) begin
        collide_access = cycle;
        collide_slverr = pslverr;
        collide_ready_access = slot_tready;
        collide_after = 1'b1;
        collide_watch = 1'b0;
      end
      if (slot_tready && !collide_ready_prev) collide_release = cycle;
      collide_ready_prev = slot_tready;
    end else begin
      collide_ready_prev = 1'b1;
    end
  end

  // a write whose access phase falls in a given cycle, with the APB idle three cycles ahead
  longint unsigned collide_expected = 0;

  task automatic collide_write_at(input logic [11:0] addr, input logic [31:0] value,
                                  input longint unsigned access, input string what);
    @(negedge clk);
    check(cycle + 3 <= access, $sformatf("testbench: %s placed too late", what));
    while (cycle + 3 < access) @(negedge clk);
    collide_addr = addr;
    collide_watch = 1'b1;
    collide_expected = access;
    fork
      begin
        logic slverr;
        u_apb.write(addr, value, 4'hF, slverr);
      end
    join_none
    @(negedge clk);
  endtask

  task automatic collide_settle(input string what);
    apb_idle();
    wait_cycles(2);
    check_eq(collide_access, collide_expected, $sformatf("testbench: access phase of %s", what));
  endtask

  function automatic logic [31:0] collide_job_status(input int count, input logic [7:0] head,
                                                     input logic [7:0] last, input int unsigned how);
    return {5'd0, 1'b1, 2'(how), last, head, 6'd0, 2'(count)};
  endfunction

  task automatic collide_stage(input job_t job);
    reg_write(REG_JOB_CFG, {job.id, 11'd0, 5'(job.limit), 2'd0, 1'(job.early), 1'(job.rate), 2'd0,
                            2'(job.mode)});
    reg_write(REG_JOB_LLR, {4'd0, 12'(job.erase), 8'd0, 8'(job.scale)});
    reg_write(REG_JOB_COUNT, job.count);
  endtask

  // cycle in which frame k is committed, from the end of frame k - 2, so that the write can be
  // placed a whole frame ahead
  function automatic longint unsigned collide_commit(input int k, input int period,
                                                     input int unsigned latency);
    return frame_end_cycle[k-2] + 1 + longint'(period) + latency;
  endfunction

  // JOB_CMD meeting the commit of a codeword. A push in the cycle the head job ends by its count
  // is refused and one in the cycle after is taken, a flush in the commit cycle of an unbounded
  // job keeps the codeword, a flush that meets the count end leaves the waiting job, and an abort
  // in the commit cycle stops the codeword it accepts
  task automatic test_collide_jobs();
    localparam int FRAMES = 18;
    localparam int REFUSED = 5;
    localparam int TAKEN = 8;
    localparam int FLUSHED = 10;
    localparam int COUNTED = 12;
    localparam int ABORTED = 14;
    localparam int IDLE = 15;
    int          frame_of_seq[17] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 16, 17};
    int          job_of_seq[17] = '{0, 0, 0, 0, 0, 0, 1, 1, 1, 2, 2, 3, 3, 4, 4, 5, 5};
    top_frame    frames[$];
    top_record   list  [$];
    job_t        jobs  [6];
    int          period;
    int unsigned latency;
    logic [31:0] data;
    u_watchdog.set_limit(300_000);
    period = frame_beats(MODE_M16);

    jobs[0] = make_job(8'hB1, 3, 1, 16, 40, 6);
    jobs[1] = make_job(8'hB2, 3, 1, 20, 36, 3);
    jobs[2] = make_job(8'hB3, 3, 1, 24, 32, 0);
    jobs[3] = make_job(8'hB4, 3, 1, 16, 40, 2);
    jobs[4] = make_job(8'hB5, 3, 1, 20, 36, 0);
    jobs[5] = make_job(8'hB6, 3, 1, 24, 32, 2);
    for (int i = 0; i < FRAMES; i++) frames.push_back(new_frame(seed * 100 + i, 0, 0));
    axi_random(100, 0, 0);
    u_slot_source.gap_percent = 0;
    setup_ring(32);
    push_job(jobs[0]);
    push_job(jobs[1]);
    reg_write(REG_IRQ_STATUS, 32'h1FFF);
    reg_write(REG_CTRL, CTRL_ENABLE);
    foreach (frames[i]) feed_frame(frames[i].h);
    plan_frame_ends(frames, 0, FRAMES);
    feed_on = 1'b1;

    for (int k = 2; k < 5; k++) rules_measure_commit(k, k - 2);
    $display("commit %0d to %0d cycles after the first beat", rules_commit_low, rules_commit_high);
    check_eq(rules_commit_high, rules_commit_low, "commit cycle not found exactly or not the same for every codeword");
    latency = rules_commit_low;

    // push with two jobs held, in the cycle the head job takes its last codeword
    collide_stage(jobs[2]);
    reg_write(REG_IRQ_STATUS, 32'h1FFF);
    collide_write_at(REG_JOB_CMD, CMD_PUSH, collide_commit(REFUSED, period, latency),
                     "push in the count end");
    collide_settle("push in the count end");
    wait_frame_end(REFUSED - 1);
    check_eq(frame_end_cycle[REFUSED-1] + 1 + latency, collide_access,
             "testbench: push not in the commit cycle of the head job's last codeword");
    check_eq(collide_slverr, 1, "PSLVERR of a push in the cycle the head job ends");
    wait_cycles(period / 2);
    reg_check(REG_JOB_STATUS, 32'h07FF_FF03, collide_job_status(1, jobs[1].id, jobs[0].id, END_BY_COUNT),
              "JOB_STATUS after a push refused in the count end");
    reg_check(REG_IRQ_STATUS, 32'((1 << IRQ_JOB_REJECT) | (1 << IRQ_JOB_END)),
              32'((1 << IRQ_JOB_REJECT) | (1 << IRQ_JOB_END)), "IRQ_STATUS.JOB_REJECT and JOB_END");
    reg_check(REG_NEXT_SEQ, 32'hFFFF, REFUSED + 1, "NEXT_SEQ after the count end");

    // push with two jobs held, in the cycle after the head job takes its last codeword
    push_job(jobs[2]);
    collide_stage(jobs[3]);
    reg_write(REG_IRQ_STATUS, 32'h1FFF);
    wait_frame_end(TAKEN - 2);
    collide_write_at(REG_JOB_CMD, CMD_PUSH, collide_commit(TAKEN, period, latency) + 1,
                     "push after the count end");
    collide_settle("push after the count end");
    wait_frame_end(TAKEN - 1);
    check_eq(frame_end_cycle[TAKEN-1] + 2 + latency, collide_access,
             "testbench: push not in the cycle after the commit of the head job's last codeword");
    check_eq(collide_slverr, 0, "PSLVERR of a push in the cycle after the head job ends");
    wait_cycles(period / 2);
    reg_check(REG_JOB_STATUS, 32'h07FF_FF03, collide_job_status(2, jobs[2].id, jobs[1].id, END_BY_COUNT),
              "JOB_STATUS after a push in the cycle after the count end");
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_JOB_REJECT), 0, "IRQ_STATUS.JOB_REJECT after an accepted push");

    // flush in the commit cycle of a job without a count
    wait_frame_end(FLUSHED - 2);
    collide_write_at(REG_JOB_CMD, JOB_CMD_FLUSH, collide_commit(FLUSHED, period, latency),
                     "flush in a commit");
    collide_settle("flush in a commit");
    wait_frame_end(FLUSHED - 1);
    check_eq(frame_end_cycle[FLUSHED-1] + 1 + latency, collide_access,
             "testbench: flush not in the commit cycle");
    wait_cycles(period / 2);
    reg_check(REG_JOB_STATUS, 32'h07FF_FF03, collide_job_status(1, jobs[3].id, jobs[2].id, END_BY_FLUSH),
              "JOB_STATUS after a flush in a commit");
    reg_check(REG_NEXT_SEQ, 32'hFFFF, FLUSHED + 1, "NEXT_SEQ after a flush in a commit");

    // flush in the cycle the head job takes its last codeword, with a job waiting
    push_job(jobs[4]);
    wait_frame_end(COUNTED - 2);
    collide_write_at(REG_JOB_CMD, JOB_CMD_FLUSH, collide_commit(COUNTED, period, latency),
                     "flush in the count end");
    collide_settle("flush in the count end");
    wait_frame_end(COUNTED - 1);
    check_eq(frame_end_cycle[COUNTED-1] + 1 + latency, collide_access,
             "testbench: flush not in the commit cycle of the head job's last codeword");
    wait_cycles(period / 2);
    reg_check(REG_JOB_STATUS, 32'h07FF_FF03, collide_job_status(1, jobs[4].id, jobs[3].id, END_BY_COUNT),
              "JOB_STATUS after a flush in the count end");
    reg_check(REG_NEXT_SEQ, 32'hFFFF, COUNTED + 1, "NEXT_SEQ after a flush in the count end");

    // abort of the head job in the commit cycle
    wait_frame_end(ABORTED - 2);
    collide_write_at(REG_JOB_CMD, JOB_CMD_ABORT | 32'(jobs[4].id) << 8,
                     collide_commit(ABORTED, period, latency), "abort in a commit");
    collide_settle("abort in a commit");
    wait_frame_end(ABORTED - 1);
    check_eq(frame_end_cycle[ABORTED-1] + 1 + latency, collide_access,
             "testbench: abort not in the commit cycle");
    wait_cycles(period / 2);
    reg_check(REG_JOB_STATUS, 32'h07FF_FF03, collide_job_status(0, 8'd0, jobs[4].id, END_BY_ABORT),
              "JOB_STATUS after an abort in a commit");
    reg_check(REG_NEXT_SEQ, 32'hFFFF, ABORTED + 1, "NEXT_SEQ after an abort in a commit");

    // a codeword with the queue empty, then a last job
    wait_frame_end(IDLE - 1);
    wait_cycles(period / 2);
    push_job(jobs[5]);
    fork
      ring_consumer();
    join_none
    start_consumer();
    feed_wait_empty(5 * period);
    wait_records(17, 100_000, "collide-jobs");
    wait_cycles(1_000);
    consumer_stop();

    check_sequence(0, 0, 17, list);
    if (list.size() == 17) begin
      foreach (list[i]) begin
        string what;
        what = $sformatf("seq %0d (frame %0d)", i, frame_of_seq[i]);
        if (i >= ABORTED - 1 && i <= ABORTED)
          check_stopped_job(list[i], frames[frame_of_seq[i]], jobs[job_of_seq[i]], i, FLAG_ABORTED, what);
        else check_decoded(list[i], frames[frame_of_seq[i]], jobs[job_of_seq[i]], i, what);
      end
      check(!list[ABORTED].flag(F_HAS_DATA) && list[ABORTED].iters() == 0,
            "codeword committed in the cycle of the abort: decoded or with data");
    end
    reg_check(REG_NEXT_SEQ, 32'hFFFF, 17, "NEXT_SEQ at the end");
    reg_check(REG_JOB_STATUS, 32'h07FF_FF03, collide_job_status(0, 8'd0, jobs[5].id, END_BY_COUNT),
              "JOB_STATUS at the end");
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, "CNT_DROP_CW");
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 1, "CNT_LOCK");
    reg_read(REG_IRQ_STATUS, data);
    check_eq(data[IRQ_LOSS], 0, "IRQ_STATUS.LOSS at the end");
    free_frames(frames);
  endtask

  // CTRL.SOFT_RESET meeting a commit, written in the commit cycle of the head job's last codeword,
  // which is accepted and ends the job by its count while the waiting job stays, and written one
  // cycle before a commit, which is then not accepted
  task automatic test_collide_soft();
    localparam int FRAMES = 14;
    localparam int IN_CYCLE = 5;
    localparam int BEFORE = 10;
    int          frame_of_seq[13] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 11, 12, 13};
    int          job_of_seq[13] = '{0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 2, 2, 2};
    top_frame    frames[$];
    top_record   list  [$];
    job_t        jobs  [3];
    int          period;
    int unsigned latency;
    int unsigned lost_upto[2];
    int unsigned count;
    logic [31:0] data;
    u_watchdog.set_limit(300_000);
    period = frame_beats(MODE_M16);

    jobs[0] = make_job(8'hA8, 3, 1, 16, 40, IN_CYCLE + 1);
    jobs[1] = make_job(8'hA9, 3, 1, 20, 36, 0);
    jobs[2] = make_job(8'hAA, 3, 1, 24, 32, 0);
    for (int i = 0; i < FRAMES; i++) frames.push_back(new_frame(seed * 100 + i, 0, 0));
    axi_random(100, 0, 0);
    u_slot_source.gap_percent = 0;
    setup_ring(32);
    push_job(jobs[0]);
    push_job(jobs[1]);
    reg_write(REG_IRQ_STATUS, 32'h1FFF);
    reg_write(REG_CTRL, CTRL_ENABLE);
    foreach (frames[i]) feed_frame(frames[i].h);
    plan_frame_ends(frames, 0, FRAMES);
    feed_on = 1'b1;

    for (int k = 2; k < 5; k++) rules_measure_commit(k, k - 2);
    $display("commit %0d to %0d cycles after the first beat", rules_commit_low, rules_commit_high);
    check_eq(rules_commit_high, rules_commit_low, "commit cycle not found exactly or not the same for every codeword");
    latency = rules_commit_low;

    // soft reset in the commit cycle of the head job's last codeword
    reg_write(REG_IRQ_STATUS, 32'h1FFF);
    collide_write_at(REG_CTRL, CTRL_ENABLE | CTRL_SOFT_RESET, collide_commit(IN_CYCLE, period, latency),
                     "soft reset in the count end");
    collide_settle("soft reset in the count end");
    reg_read(REG_NEXT_SEQ, data);
    lost_upto[0] = data[15:0];
    check_eq(frame_end_cycle[IN_CYCLE-1] + 1 + latency, collide_access,
             "testbench: soft reset not in the commit cycle of the head job's last codeword");
    check_eq(lost_upto[0], IN_CYCLE + 1, "NEXT_SEQ during a soft reset written in a commit");
    reg_wait(REG_CTRL, CTRL_SOFT_RESET, 0, 20_000, "CTRL.SOFT_RESET cleared");
    $display("%0d: soft reset in the commit cycle, datapath released at %0d", cycle, collide_release);
    reg_check(REG_JOB_STATUS, 32'h07FF_FF03, collide_job_status(1, jobs[1].id, jobs[0].id, END_BY_COUNT),
              "JOB_STATUS after a soft reset in the count end");
    reg_check(REG_IRQ_STATUS, 32'((1 << IRQ_SOFT_DONE) | (1 << IRQ_JOB_END)),
              32'((1 << IRQ_SOFT_DONE) | (1 << IRQ_JOB_END)), "IRQ_STATUS.SOFT_DONE and JOB_END");
    reg_check(REG_NEXT_SEQ, 32'hFFFF, IN_CYCLE + 1, "NEXT_SEQ after the first soft reset");

    // soft reset one cycle before a commit in LOCK
    wait_frame_end(BEFORE - 2);
    reg_check(REG_STATUS, 32'h3, SYNC_LOCK, "STATUS.SYNC before the second soft reset");
    collide_write_at(REG_CTRL, CTRL_ENABLE | CTRL_SOFT_RESET, collide_commit(BEFORE, period, latency) - 1,
                     "soft reset before a commit");
    collide_settle("soft reset before a commit");
    reg_read(REG_NEXT_SEQ, data);
    lost_upto[1] = data[15:0];
    check_eq(frame_end_cycle[BEFORE-1] + latency, collide_access,
             "testbench: soft reset not one cycle before the commit");
    check_eq(lost_upto[1], BEFORE, "NEXT_SEQ during a soft reset written one cycle before a commit");
    reg_wait(REG_CTRL, CTRL_SOFT_RESET, 0, 20_000, "CTRL.SOFT_RESET cleared");
    reg_check(REG_JOB_STATUS, 32'h07FF_FF03, collide_job_status(0, 8'd0, jobs[1].id, END_SOFT_RESET),
              "JOB_STATUS after a soft reset with no job waiting");
    reg_check(REG_NEXT_SEQ, 32'hFFFF, BEFORE, "NEXT_SEQ after the second soft reset");
    push_job(jobs[2]);

    fork
      ring_consumer();
    join_none
    start_consumer();
    feed_wait_empty(5 * period);
    drain_records(100_000, count);
    consumer_stop();
    check_eq(count, 13, "codewords accepted");
    check_sequence(0, 0, 13, list);
    if (list.size() == 13) begin
      check(list[IN_CYCLE].flags() == FLAGS_LOST, $sformatf(
            "seq %0d, committed in the cycle of the soft-reset write: FLAGS 0x%03h, expected LOST_RESET",
            IN_CYCLE, list[IN_CYCLE].flags()));
      foreach (list[i]) begin
        string what;
        what = $sformatf("seq %0d (frame %0d)", i, frame_of_seq[i]);
        if (list[i].flag(F_LOST_RESET)) begin
          check(i >= 4 && i <= IN_CYCLE || i >= BEFORE - 2 && i < BEFORE, $sformatf(
                "%s: lost to reset, but not one of the codewords in flight at a soft reset", what));
          $display("%s: lost to reset", what);
        end else begin
          check_decoded(list[i], frames[frame_of_seq[i]], jobs[job_of_seq[i]], i, what);
        end
      end
    end
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, "CNT_DROP_CW");
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 0, "CNT_LOCK_LOSS");
    free_frames(frames);
  endtask

  // a soft reset with a write queued a number of edges after the datapath reset is first seen,
  // which places its access phase that many cycles after the third cycle of the reset
  task automatic collide_write_in_reset(input logic [11:0] addr, input logic [31:0] value,
                                        input int unsigned edges, input string what);
    longint unsigned start;
    fork
      begin
        logic slverr;
        u_apb.write(REG_CTRL, CTRL_ENABLE | CTRL_SOFT_RESET, 4'hF, slverr);
      end
    join_none
    start = cycle;
    do @(negedge clk); while (slot_tready && cycle - start < 20_000);
    check(!slot_tready, $sformatf("%s: datapath reset not seen", what));
    repeat (edges) @(negedge clk);
    collide_addr = addr;
    collide_watch = 1'b1;
    collide_expected = cycle + 3;
    fork
      begin
        logic slverr;
        u_apb.write(addr, value, 4'hF, slverr);
      end
    join_none
    @(negedge clk);
    collide_settle(what);
    reg_wait(REG_CTRL, CTRL_SOFT_RESET, 0, 20_000, $sformatf("%s: CTRL.SOFT_RESET cleared", what));
    $display("%0d: %s, access phase in cycle %0d, datapath released in cycle %0d", cycle, what,
             collide_access, collide_release);
  endtask

  task automatic collide_arm_in_reset(input logic [31:0] arm, input int unsigned edges,
                                      input string what);
    collide_write_in_reset(REG_INJ_CMD, arm, edges, what);
  endtask

  // INJ_CMD next to the end of a soft reset. An arm in the last cycle of the datapath reset is
  // lost, and one in the cycle in which the soft reset is complete acts
  task automatic test_collide_inj();
    localparam int unsigned FRAMES = 6;
    top_frame        frames[$];
    top_record       list  [$];
    job_t            jobs  [3];
    logic     [31:0] counts[4];
    logic     [31:0] counts_before[4];
    u_watchdog.set_limit(300_000);

    for (int j = 0; j < 3; j++) jobs[j] = make_job(8'(8'h91 + j), 4, 1, 16, 40, 0);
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

    // double arm in the last cycle of the datapath reset
    consumer_stop();
    push_job(jobs[1]);
    collide_arm_in_reset(INJ_CHSTORE | INJ_EXTR | INJ_DOUBLE, 1, "arm in the last reset cycle");
    check(!collide_ready_access && collide_ready_next, $sformatf(
          "testbench: arm not in the last cycle of the datapath reset (o_slot_tready %0b, then %0b)",
          collide_ready_access, collide_ready_next));
    start_consumer();
    rules_feed_and_wait(frames, 2, 2, 4, "after the arm in the last reset cycle");
    rules_ecc_counters(counts);
    foreach (counts[i])
      check_eq(counts[i], 0, $sformatf("ECC counter %0d after an arm in the last reset cycle", i));

    // single arm in the first cycle in which the soft reset is complete
    rules_ecc_counters(counts_before);
    consumer_stop();
    push_job(jobs[2]);
    collide_arm_in_reset(INJ_CHSTORE | INJ_EXTR, 3, "arm after the soft reset");
    check(collide_ready_access && collide_access == collide_release + 1, $sformatf(
          "testbench: arm not in the second cycle after the datapath reset (access %0d, release %0d)",
          collide_access, collide_release));
    start_consumer();
    rules_feed_and_wait(frames, 4, 2, 6, "after the arm after the soft reset");
    rules_ecc_counters(counts);
    check(counts[0] > counts_before[0], "arm after the soft reset: CNT_CH_SEC unchanged");
    check_eq(counts[1], counts_before[1], "arm after the soft reset: CNT_CH_DED");
    check(counts[2] > counts_before[2], "arm after the soft reset: CNT_EXT_SEC unchanged");
    check_eq(counts[3], counts_before[3], "arm after the soft reset: CNT_EXT_DED");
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

  // RING_RD_IDX written while the DMA waits on a full ring. A write that frees no entry starts
  // nothing, and one that frees an entry, the wrap of the read index included, starts the next
  // record after the access cycle, always the same number of cycles after it
  int collide_ring_latency[$];

  task automatic collide_ring_advance(input int unsigned index, input int unsigned records_before,
                                      input string what);
    longint unsigned access;
    wait_records(records_before, 100_000, what);
    wait_cycles(6_000);
    reg_check(REG_RING_WR_IDX, 32'hFFFF, records_before % 2, $sformatf("%s: RING_WR_IDX", what));
    reg_check(REG_STATUS, 32'h10, 32'h10, $sformatf("%s: STATUS.BUSY with a record held", what));
    access = cycle + 8;
    collide_write_at(REG_RING_RD_IDX, index, access, what);
    collide_settle(what);
    wait_cycles(40);
    check_eq(rules_starts_between(access - 6_000, access), 0, $sformatf(
             "%s: records started with the ring full, up to the access cycle", what));
    check_eq(rules_starts_between(access, access + 40), 1, $sformatf(
             "%s: records started within 40 cycles of the access cycle", what));
    foreach (rules_record_start[i]) begin
      if (rules_record_start[i] > access && rules_record_start[i] <= access + 40) begin
        $display("%s: first address %0d cycles after the access phase", what,
                 rules_record_start[i] - access);
        collide_ring_latency.push_back(int'(rules_record_start[i] - access));
      end
    end
    ring_rd = index;
  endtask

  task automatic test_collide_ring();
    localparam int unsigned FRAMES = 3;
    top_frame    frames[$];
    top_record   list  [$];
    job_t        job;
    longint unsigned access;
    u_watchdog.set_limit(200_000);

    job = make_job(8'h9C, 3, 1, 16, 40, 0);
    for (int i = 0; i < FRAMES; i++) frames.push_back(new_frame(seed * 100 + i, 0, 0));
    axi_random(100, 0, 0);
    u_slot_source.gap_percent = 0;
    setup_ring(2);
    push_job(job);
    reg_write(REG_IRQ_STATUS, 32'h1FFF);
    reg_write(REG_CTRL, CTRL_ENABLE);
    foreach (frames[i]) feed_frame(frames[i].h);
    feed_on = 1'b1;

    // a write of the same index leaves the ring full
    wait_records(1, 100_000, "first record");
    feed_wait_empty(100_000);
    wait_cycles(6_000);
    access = cycle + 8;
    collide_write_at(REG_RING_RD_IDX, 0, access, "unchanged read index");
    collide_settle("unchanged read index");
    wait_cycles(2_000);
    check_eq(rules_starts_between(access - 6_000, cycle), 0,
             "records started after a write that frees no entry");
    check_eq(records_valid(), 1, "records after a write that frees no entry");

    collide_ring_advance(1, 1, "read index advanced");
    collide_ring_advance(0, 2, "read index wrapped");
    check(collide_ring_latency.size() == 2 && collide_ring_latency[0] == collide_ring_latency[1],
          "first address not the same number of cycles after each write that frees an entry");
    wait_records(FRAMES, 100_000, "collide-ring");
    wait_cycles(500);

    check_sequence(0, 0, FRAMES, list);
    if (list.size() == FRAMES)
      foreach (list[i]) check_decoded(list[i], frames[i], job, i, $sformatf("seq %0d", i));
    reg_check(REG_RING_WR_IDX, 32'hFFFF, FRAMES % 2, "RING_WR_IDX at the end");
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, "CNT_DROP_CW");
    free_frames(frames);
  endtask
