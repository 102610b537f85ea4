  localparam logic [11:0] REG_CNT_AXI_ERROR = 12'h13C;
  localparam logic [11:0] REG_CNT_BRESP_LATE = 12'h140;
  localparam logic [31:0] STATUS_JOB_ACTIVE = 32'h80;
  localparam int unsigned IRQ_AXI_ERROR = 8;
  localparam int unsigned IRQ_RESPONSE_TIMEOUT = 9;

  // apb access phases, datapath reset windows and record starts, sampled at one edge
  longint unsigned rules_soft_write = 0;
  longint unsigned rules_dp_start = 0;
  longint unsigned rules_inj_access = 0;
  bit              rules_inj_in_reset = 1'b0;
  int unsigned     rules_inj_reset_cycle = 0;
  int unsigned     rules_dp_cycles = 0;
  longint unsigned rules_ctrl_access = 0;
  longint unsigned rules_record_start[$];
  logic            rules_ready_prev = 1'b1;
  logic            rules_aw_wait_prev = 1'b0;
  bit              rules_aw_watch = 1'b0;
  logic     [39:0] rules_aw_addr = '0;
  int unsigned     rules_aw_changes = 0;
  int unsigned     rules_ready_low = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      rules_dp_cycles = slot_tready ? 0 : rules_dp_cycles + 1;
      if (!slot_tready && rules_ready_prev) rules_dp_start = cycle;
      if (!slot_tready) rules_ready_low++;
      if (psel && penable && pready && pwrite) begin
        if (paddr == REG_CTRL) rules_ctrl_access = cycle;
        if (paddr == REG_CTRL && pwdata[2]) rules_soft_write = cycle;
        if (paddr == REG_INJ_CMD) begin
          rules_inj_access = cycle;
          rules_inj_in_reset = !slot_tready;
          rules_inj_reset_cycle = rules_dp_cycles;
        end
      end
      if (awvalid && !rules_aw_wait_prev && awaddr[10:0] == 11'd0)
        rules_record_start.push_back(cycle);
      if (rules_aw_watch && (!awvalid || awaddr != rules_aw_addr)) rules_aw_changes++;
      rules_ready_prev = slot_tready;
      rules_aw_wait_prev = awvalid && !awready;
    end else begin
      rules_ready_prev = 1'b1;
      rules_aw_wait_prev = 1'b0;
      rules_dp_cycles = 0;
    end
  end

  function automatic int unsigned rules_starts_between(input longint unsigned from,
                                                       input longint unsigned upto);
    int unsigned n;
    n = 0;
    foreach (rules_record_start[i])
      if (rules_record_start[i] > from && rules_record_start[i] <= upto) n++;
    return n;
  endfunction

  // CTRL.ENABLE cleared and set again during a job, and codewords that arrive while no job is
  // queued
  task automatic test_enable_pause();
    localparam int unsigned FRAMES = 11;
    localparam int unsigned PUSH_FRAME = 3;
    localparam int unsigned OFF_FRAME = 5;
    localparam int unsigned ON_FRAME = 8;
    int              accepted[6] = '{0, 1, 4, 5, 9, 10};
    top_frame        frames[$];
    top_record       list  [$];
    job_t            first_job;
    job_t            second_job;
    int              period;
    longint unsigned off_access;
    longint unsigned on_access;
    int unsigned     starts_before;
    logic     [31:0] data;
    u_watchdog.set_limit(300_000);
    period = frame_beats(MODE_M16);

    first_job = make_job(8'hC1, 4, 1, 16, 40, 2);
    second_job = make_job(8'hC2, 4, 1, 24, 32, 0);
    for (int i = 0; i < FRAMES; i++) frames.push_back(new_frame(seed * 100 + i, 0, 0));
    axi_random(80, 20, 40);
    u_slot_source.gap_percent = 0;
    setup_ring(16);
    push_job(first_job);
    reg_write(REG_IRQ_STATUS, 32'h1FFF);
    reg_write(REG_CTRL, CTRL_ENABLE);
    fork
      ring_consumer();
    join_none
    start_consumer();
    foreach (frames[i]) feed_frame(frames[i].h);
    plan_frame_ends(frames, 0, FRAMES);
    feed_on = 1'b1;

    // first job ends by its count, then no job for two codewords
    wait_frame_end(1);
    wait_cycles(period / 2);
    reg_check(REG_JOB_STATUS, 32'h07FF_FF03, {5'd0, 1'b1, 2'd0, first_job.id, 16'd0},
              "JOB_STATUS after the first job's count");
    reg_check(REG_STATUS, STATUS_JOB_ACTIVE, 0, "STATUS.JOB_ACTIVE with the queue empty");
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_JOB_END), 32'(1 << IRQ_JOB_END), "IRQ_STATUS.JOB_END");
    wait_frame_end(PUSH_FRAME - 1);
    wait_cycles(period / 2);
    reg_check(REG_NEXT_SEQ, 32'hFFFF, 2, "NEXT_SEQ with no job queued");
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, "CNT_DROP_CW with no job queued");
    reg_check(REG_CNT_DROP_BEAT, 32'hFFFF_FFFF, 0, "CNT_DROP_BEAT with no job queued");
    $display("%0d: second job pushed in frame %0d", cycle, PUSH_FRAME);
    push_job(second_job);
    reg_check(REG_STATUS, STATUS_JOB_ACTIVE, STATUS_JOB_ACTIVE, "STATUS.JOB_ACTIVE after the push");

    // acceptance and the dma paused
    wait_frame_end(OFF_FRAME - 1);
    wait_cycles(period / 2);
    reg_write(REG_CTRL, 0);
    off_access = rules_ctrl_access;
    starts_before = rules_starts_between(0, off_access + 1);
    $display("%0d: CTRL.ENABLE cleared in frame %0d, %0d records started", cycle, OFF_FRAME,
             starts_before);
    reg_check(REG_NEXT_SEQ, 32'hFFFF, 4, "NEXT_SEQ when CTRL.ENABLE is cleared");
    wait_frame_end(ON_FRAME - 1);
    wait_cycles(period / 2);
    reg_check(REG_NEXT_SEQ, 32'hFFFF, 4, "NEXT_SEQ while CTRL.ENABLE is 0");
    reg_check(REG_JOB_ACCEPTED, 32'hFFFF_FFFF, 2, "JOB_ACCEPTED while CTRL.ENABLE is 0");
    reg_check(REG_JOB_STATUS, 32'h0000_FF03, {16'd0, second_job.id, 8'd1},
              "JOB_STATUS while CTRL.ENABLE is 0");
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, "CNT_DROP_CW while CTRL.ENABLE is 0");
    check_eq(rules_starts_between(off_access + 1, cycle), 0,
             "records whose first address was raised from the second cycle after the access phase clearing CTRL.ENABLE");
    reg_check(REG_STATUS, 32'h3, SYNC_LOCK, "STATUS.SYNC while CTRL.ENABLE is 0");
    check_eq(records_valid(), starts_before, "records started before CTRL.ENABLE was cleared and not finished");
    check(records_valid() < 4, "no record held back while CTRL.ENABLE is 0");
    reg_check(REG_STATUS, 32'h10, 32'h10, "STATUS.BUSY with decoded codewords held back");
    $display("%0d: %0d records while paused, %0d codewords accepted", cycle, records_valid(), 4);
    reg_write(REG_CTRL, CTRL_ENABLE);
    on_access = rules_ctrl_access;
    $display("%0d: CTRL.ENABLE set in frame %0d", cycle, ON_FRAME);

    feed_wait_empty(100_000);
    wait_records(6, 100_000, "enable-pause");
    wait_cycles(2_000);
    consumer_stop();
    check_sequence(0, 0, 6, list);
    if (list.size() == 6) begin
      foreach (list[i]) begin
        check_decoded(list[i], frames[accepted[i]], (i < 2) ? first_job : second_job, i,
                      $sformatf("seq %0d (frame %0d)", i, accepted[i]));
        if (i >= int'(starts_before) && i < 4)
          check(list[i].cycle > on_access, $sformatf(
                "seq %0d: record written while CTRL.ENABLE was 0", i));
      end

      // the first record held back waited for the dma, so it follows the write closely
      check(starts_before < 4, "records started before CTRL.ENABLE was cleared");
      if (starts_before < 4) begin
        $display("first record held back written %0d cycles after CTRL.ENABLE was set",
                 list[starts_before].cycle - on_access);
        check(list[starts_before].cycle - on_access < 2_000,
              "first record held back not written within 2,000 cycles of CTRL.ENABLE (its decode had not ended)");
      end
    end
    check(rules_starts_between(on_access, cycle) != 0, "no record started after CTRL.ENABLE was set");
    reg_check(REG_NEXT_SEQ, 32'hFFFF, 6, "NEXT_SEQ at the end");
    reg_check(REG_JOB_ACCEPTED, 32'hFFFF_FFFF, 4, "JOB_ACCEPTED at the end");
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, "CNT_DROP_CW at the end");
    reg_check(REG_CNT_DROP_BEAT, 32'hFFFF_FFFF, 0, "CNT_DROP_BEAT at the end");
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 1, "CNT_LOCK at the end, sync held through the pause");
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 0, "CNT_LOCK_LOSS at the end");
    reg_check(REG_CNT_RECORDS, 32'hFFFF_FFFF, 6, "CNT_RECORDS at the end");
    reg_check(REG_STATUS, 32'h10, 0, "STATUS.BUSY with every record written");
    reg_read(REG_IRQ_STATUS, data);
    check_eq(data[IRQ_DROP], 0, "IRQ_STATUS.DROP at the end");
    free_frames(frames);
  endtask

  // error responses owed at a soft reset that return after it, which are discarded
  task automatic test_late_error();
    localparam int unsigned FRAMES = 14;
    localparam int unsigned B_HOLD = 3_000;
    top_frame        frames[$];
    top_record       list  [$];
    job_t            jobs  [$];
    int unsigned     lost_upto[$];
    int unsigned     upto;
    int unsigned     count;
    int unsigned     marked;
    int unsigned     marked_bursts[$];
    longint unsigned responses_held;
    longint unsigned start;
    longint unsigned release_cycle;
    longint unsigned release_beats;
    logic     [31:0] data;
    u_watchdog.set_limit(600_000);

    for (int i = 0; i < FRAMES; i++) frames.push_back(new_frame(seed * 100 + i, 0, 0));
    jobs.push_back(make_job(8'hD1, 3, 0, 16, 40, 0));
    jobs.push_back(make_job(8'hD2, 3, 0, 16, 40, 0));
    axi_random(70, 100, 200);
    u_slot_source.gap_percent = 0;
    setup_ring(8);
    push_job(jobs[0]);
    reg_write(REG_IRQ_STATUS, 32'h1FFF);
    reg_write(REG_CTRL, CTRL_ENABLE);
    fork
      ring_consumer();
    join_none
    start_consumer();
    foreach (frames[i]) feed_frame(frames[i].h);
    feed_on = 1'b1;
    dp_watch = 1'b1;

    // every response owed at the reset is held until after it
    wait_records(2, 100_000, "before the soft reset");
    start = cycle;
    while (!(awvalid || wvalid) && cycle - start < 100_000) @(posedge clk);
    consumer_stop();
    push_job(jobs[1]);
    u_memory.stall_b(B_HOLD);
    wait_cycles(2);
    responses_held = u_memory.responses_sent;
    $display("%0d: soft reset with AWVALID %0b WVALID %0b", cycle, awvalid, wvalid);
    soft_reset_now(upto);
    lost_upto.push_back(upto);
    release_cycle = dp_release_cycle;
    release_beats = dp_release_beats;
    check_eq(u_memory.responses_sent, responses_held, "responses returned before they were made errors");

    // the owed responses return as SLVERR and DECERR
    marked = 0;
    foreach (u_memory.bursts[i]) begin
      if (u_memory.bursts[i].b_cycle == u_memory.NEVER && u_memory.bursts[i].aw_cycle <= release_cycle) begin
        u_memory.bursts[i].resp = (marked % 2 == 0) ? 2'b10 : 2'b11;
        marked_bursts.push_back(i);
        marked++;
      end
    end
    $display("%0d: %0d responses owed at the soft reset made errors", cycle, marked);
    check(marked != 0, "no response owed at the soft reset");
    start_consumer();

    feed_wait_empty(300_000);
    drain_records(300_000, count);
    consumer_stop();
    foreach (marked_bursts[i]) begin
      check(u_memory.bursts[marked_bursts[i]].b_cycle != u_memory.NEVER &&
            u_memory.bursts[marked_bursts[i]].b_cycle > release_cycle, $sformatf(
            "burst %0d: error response not returned after the soft reset", marked_bursts[i]));
    end
    reg_check(REG_STATUS, 32'(1 << STATUS_HALTED), 0, "STATUS.HALTED after discarded error responses");
    reg_check(REG_CNT_AXI_ERROR, 32'hFFFF_FFFF, 0, "CNT_AXI_ERR after discarded error responses");
    reg_check(REG_CNT_BRESP_LATE, 32'hFFFF_FFFF, 0, "CNT_BRESP_TIMEOUT");
    reg_read(REG_IRQ_STATUS, data);
    check_eq(data[IRQ_AXI_ERROR], 0, "IRQ_STATUS.AXI_ERR after discarded error responses");
    check_eq(data[IRQ_RESPONSE_TIMEOUT], 0, "IRQ_STATUS.TIMEOUT");

    check_sequence(0, 0, count, list);
    check_soft_window(list, release_cycle, cycle, upto, upto, first_frame_from(release_beats), frames,
                      "soft reset");
    check_epochs(list, frames, jobs, lost_upto);
    begin
      int unsigned after;
      after = 0;
      foreach (list[i]) if (list[i].cycle > release_cycle && !list[i].flag(F_LOST_RESET)) after++;
      $display("%0d records, %0d decoded after the soft reset", count, after);
      check(after >= 2, "fewer than two codewords decoded after the soft reset");
    end
    reg_check(REG_CNT_RECORDS, 32'hFFFF_FFFF, count, "CNT_RECORDS");
    free_frames(frames);
  endtask

  // registers that a soft reset keeps, read before and after it
  localparam int RULES_KEPT = 35;
  localparam logic [11:0] RULES_KEPT_ADDR[RULES_KEPT] = '{
      12'h008, 12'h014, 12'h020, 12'h024, 12'h028, 12'h038, 12'h03C, 12'h040, 12'h044, 12'h048,
      12'h050, 12'h054, 12'h058, 12'h05C, 12'h060, 12'h064, 12'h068, 12'h070, 12'h100, 12'h104,
      12'h108, 12'h10C, 12'h110, 12'h114, 12'h118, 12'h11C, 12'h120, 12'h124, 12'h128, 12'h12C,
      12'h130, 12'h134, 12'h138, 12'h13C, 12'h140
  };

  task automatic rules_read_kept(output logic [31:0] values[RULES_KEPT]);
    for (int i = 0; i < RULES_KEPT; i++) reg_read(RULES_KEPT_ADDR[i], values[i]);
  endtask

  // a soft reset with the input and the dma idle; returns the cycles from the write to the
  // datapath reset
  task automatic rules_soft_reset(output int unsigned delay);
    reg_write(REG_CTRL, CTRL_ENABLE | CTRL_SOFT_RESET);
    reg_wait(REG_CTRL, CTRL_SOFT_RESET, 0, 20_000, "CTRL.SOFT_RESET cleared");
    delay = int'(rules_dp_start - rules_soft_write);
    check(rules_dp_start > rules_soft_write, "soft reset: datapath reset not seen at the slot input");
  endtask

  task automatic rules_ecc_counters(output logic [31:0] counts[4]);
    reg_read(REG_CNT_CH_SEC, counts[0]);
    reg_read(REG_CNT_CH_DED, counts[1]);
    reg_read(REG_CNT_EXT_SEC, counts[2]);
    reg_read(REG_CNT_EXT_DED, counts[3]);
  endtask

  task automatic rules_feed_and_wait(ref top_frame frames[$], input int first, input int count,
                                     input int unsigned records, input string what);
    for (int i = first; i < first + count; i++) feed_frame(frames[i].h);
    feed_on = 1'b1;
    feed_wait_empty(100_000);
    wait_records(records, 100_000, what);
    wait_cycles(500);
  endtask

  // error injection arms: a second arm replaces the first, a soft reset disarms both memories,
  // and an arm written while the datapath is in reset is lost
  task automatic test_inj_arm();
    localparam int unsigned FRAMES = 8;
    localparam int unsigned REPLACED = 2;
    localparam int unsigned CONTROL = 7;
    localparam logic [31:0] IRQ_ENABLE_VALUE = 32'h1000;
    top_frame        frames[$];
    top_record       list  [$];
    job_t            jobs  [3];
    logic     [31:0] kept_before[RULES_KEPT];
    logic     [31:0] kept_after [RULES_KEPT];
    logic     [31:0] counts[4];
    logic     [31:0] counts_now[4];
    logic     [31:0] irq_before;
    logic     [31:0] data;
    int unsigned     delay;
    int unsigned     reads;
    u_watchdog.set_limit(400_000);

    for (int j = 0; j < 3; j++) jobs[j] = make_job(8'(8'hA1 + j), 4, 1, 16, 40, 0);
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
    rules_feed_and_wait(frames, 0, REPLACED, REPLACED, "lock");

    // a double arm replaced by a single one before the write
    reg_write(REG_INJ_CMD, INJ_CHSTORE | INJ_DOUBLE);
    reg_write(REG_INJ_CMD, INJ_CHSTORE);
    rules_feed_and_wait(frames, REPLACED, 1, REPLACED + 1, "replaced arm");
    rules_ecc_counters(counts);
    check(counts[0] != 0, "replaced arm: CNT_CH_SEC is 0");
    check_eq(counts[1], 0, "replaced arm: CNT_CH_DED");
    check_eq(counts[2], 0, "replaced arm: CNT_EXT_SEC");
    check_eq(counts[3], 0, "replaced arm: CNT_EXT_DED");
    reg_check(REG_IRQ_STATUS, 32'((1 << IRQ_ECC_SEC) | (1 << IRQ_ECC_DED)), 32'(1 << IRQ_ECC_SEC),
              "replaced arm: IRQ_STATUS.ECC_SEC and ECC_DED");

    // a soft reset after a double arm into both memories, with settings to keep
    consumer_stop();
    push_job(jobs[1]);
    reg_write(REG_IRQ_ENABLE, IRQ_ENABLE_VALUE);
    reg_write(REG_SYNC_CFG, 32'h0004_0000);
    reg_write(REG_WDOG, 32'h0005_0000);
    reg_write(12'h048, 32'h0020_0000);
    reg_write(REG_ENC_CTRL, 32'h0000_2120);
    rules_read_kept(kept_before);
    reg_read(REG_IRQ_STATUS, irq_before);
    reg_write(REG_INJ_CMD, INJ_CHSTORE | INJ_EXTR | INJ_DOUBLE);
    rules_soft_reset(delay);
    $display("%0d: soft reset, datapath reset %0d cycles after the write", cycle, delay);
    rules_read_kept(kept_after);
    for (int i = 0; i < RULES_KEPT; i++)
      check_eq(kept_after[i], kept_before[i], $sformatf("register 0x%03h across the soft reset", RULES_KEPT_ADDR[i]));
    reg_check(REG_IRQ_STATUS, 32'hFFFF_FFFF,
              irq_before | 32'(1 << IRQ_SOFT_DONE) | 32'(1 << IRQ_JOB_END),
              "IRQ_STATUS across the soft reset");
    reg_check(REG_STATUS, 32'hFFFF_FFFF, STATUS_JOB_ACTIVE, "STATUS after the soft reset");
    reg_check(REG_JOB_STATUS, 32'h07FF_FF03, {5'd0, 1'b1, 2'(END_SOFT_RESET), jobs[0].id, jobs[1].id, 8'd1},
              "JOB_STATUS after the soft reset");
    check_eq(irq, 0, "o_irq with no enabled event");
    reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_SOFT_DONE));
    start_consumer();
    rules_feed_and_wait(frames, REPLACED + 1, 2, REPLACED + 3, "after the disarming soft reset");
    rules_ecc_counters(counts_now);
    foreach (counts[i])
      check_eq(counts_now[i], counts[i], $sformatf("ECC counter %0d after the disarming soft reset", i));

    // an arm whose access phase falls in the datapath reset
    consumer_stop();
    push_job(jobs[2]);
    reads = (delay + 2) / 2 - 1;
    fork
      begin
        logic slverr;
        u_apb.write(REG_CTRL, CTRL_ENABLE | CTRL_SOFT_RESET, 4'hF, slverr);
      end
    join_none
    @(negedge clk);
    for (int i = 0; i < reads; i++) begin
      fork
        begin
          logic [31:0] value;
          logic slverr;
          u_apb.read(REG_ID, value, slverr);
        end
      join_none
      @(negedge clk);
    end
    fork
      begin
        logic slverr;
        u_apb.write(REG_INJ_CMD, INJ_CHSTORE | INJ_EXTR | INJ_DOUBLE, 4'hF, slverr);
      end
    join_none
    @(negedge clk);
    apb_idle();
    $display("%0d: arm written %0d cycles after the soft-reset write, in cycle %0d of the datapath reset",
             cycle, rules_inj_access - rules_soft_write, rules_inj_reset_cycle);
    check(rules_inj_in_reset, "arm in reset: access phase not in the datapath reset (testbench timing)");
    reg_wait(REG_CTRL, CTRL_SOFT_RESET, 0, 20_000, "CTRL.SOFT_RESET cleared");
    reg_check(REG_STATUS, 32'h3, SYNC_SEARCH, "STATUS.SYNC after the soft reset");
    reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_SOFT_DONE));
    start_consumer();
    rules_feed_and_wait(frames, REPLACED + 3, 2, REPLACED + 5, "after the arm in reset");
    rules_ecc_counters(counts_now);
    foreach (counts[i])
      check_eq(counts_now[i], counts[i], $sformatf("ECC counter %0d after the arm in reset", i));

    // single arms into both memories still act
    reg_write(REG_INJ_CMD, INJ_CHSTORE | INJ_EXTR);
    rules_feed_and_wait(frames, CONTROL, 1, CONTROL + 1, "single arms");
    rules_ecc_counters(counts_now);
    check(counts_now[0] > counts[0], "single arms: CNT_CH_SEC unchanged");
    check_eq(counts_now[1], 0, "single arms: CNT_CH_DED");
    check(counts_now[2] > counts[2], "single arms: CNT_EXT_SEC unchanged");
    check_eq(counts_now[3], 0, "single arms: CNT_EXT_DED");
    consumer_stop();

    check_sequence(0, 0, FRAMES, list);
    if (list.size() == FRAMES) begin
      foreach (list[i]) begin
        job_t job;
        string what;
        job = jobs[(i <= REPLACED) ? 0 : (i < REPLACED + 3) ? 1 : 2];
        what = $sformatf("seq %0d", i);
        if (i == REPLACED || i == CONTROL) check_decoded_sec(list[i], frames[i], job, i, what);
        else check_decoded(list[i], frames[i], job, i, what);
      end
    end
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 0, "CNT_LOCK_LOSS after two soft resets");
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_LOSS), 0, "IRQ_STATUS.LOSS after two soft resets");
    free_frames(frames);
  endtask

  // a soft reset held in its drain by an address that is never accepted, ended by the hard reset
  task automatic test_soft_stuck();
    localparam int unsigned BEFORE = 5;
    localparam int unsigned AFTER = 3;
    localparam int unsigned STUCK = 20_000;
    localparam int RESET_VALUES = 30;
    localparam logic [11:0] RESET_ADDR[RESET_VALUES] = '{
        12'h008, 12'h00C, 12'h010, 12'h014, 12'h020, 12'h024, 12'h028, 12'h030, 12'h034, 12'h038,
        12'h03C, 12'h040, 12'h044, 12'h048, 12'h050, 12'h054, 12'h058, 12'h05C, 12'h060, 12'h064,
        12'h068, 12'h070, 12'h100, 12'h108, 12'h10C, 12'h124, 12'h128, 12'h130, 12'h13C, 12'h140
    };
    localparam logic [31:0] RESET_VALUE[RESET_VALUES] = '{
        32'h0, 32'h0, 32'h0, 32'h0, 32'h0000_0820, 32'h0028_0010, 32'h0, 32'h0, 32'h0, 32'h0,
        32'h0, 32'h0003_0000, 32'h0004_0000, 32'h0010_0000, 32'h0, 32'h0, 32'h0000_0010, 32'h0,
        32'h0, 32'h0B0C_0E10, 32'h0809_0A0D, 32'h0000_1000, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0,
        32'h0, 32'h0
    };
    top_frame        frames[$];
    top_record       list  [$];
    job_t            job;
    logic     [31:0] data;
    logic     [31:0] next_seq;
    logic     [31:0] drops;
    logic            slverr;
    int unsigned     bursts_held;
    int unsigned     ready_low;
    int unsigned     before_records;
    longint unsigned start;
    u_watchdog.set_limit(400_000);

    job = make_job(8'hE7, 4, 0, 20, 36, 0);
    for (int i = 0; i < BEFORE + AFTER; i++) frames.push_back(new_frame(seed * 100 + i, 0, 0));
    axi_random(100, 0, 0);
    u_slot_source.gap_percent = 0;
    setup_ring(8);
    push_job(job);
    reg_write(REG_IRQ_STATUS, 32'h1FFF);
    reg_write(REG_IRQ_ENABLE, 32'h1FFF);
    reg_write(REG_CTRL, CTRL_ENABLE);
    fork
      ring_consumer();
    join_none
    start_consumer();
    for (int i = 0; i < BEFORE; i++) feed_frame(frames[i].h);
    feed_on = 1'b1;

    // an address raised and never accepted, then the soft reset
    wait_records(1, 100_000, "before the held address");
    u_memory.aw_stall = 1'b1;
    start = cycle;
    while (!awvalid && cycle - start < 100_000) @(posedge clk);
    check(awvalid, "no address raised while the write address channel is held");
    consumer_stop();
    bursts_held = u_memory.bursts.size();
    rules_aw_addr = awaddr;
    rules_aw_watch = 1'b1;
    ready_low = rules_ready_low;
    reg_write(REG_CTRL, CTRL_ENABLE | CTRL_SOFT_RESET);
    $display("%0d: soft reset with the address 0x%0h held", cycle, awaddr);
    wait_cycles(20);
    reg_read(REG_NEXT_SEQ, next_seq);
    reg_read(REG_CNT_DROP_CW, drops);
    wait_cycles(STUCK);
    reg_check(REG_CTRL, CTRL_SOFT_RESET, CTRL_SOFT_RESET, "CTRL.SOFT_RESET with the address held");
    reg_check(REG_STATUS, 32'(1 << STATUS_SOFT_BUSY), 32'(1 << STATUS_SOFT_BUSY), "STATUS.SOFT_BUSY with the address held");
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_SOFT_DONE), 0, "IRQ_STATUS.SOFT_DONE with the address held");
    reg_check(REG_NEXT_SEQ, 32'hFFFF_FFFF, next_seq, "NEXT_SEQ with the soft reset held");
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, drops, "CNT_DROP_CW with the soft reset held");
    check_eq(rules_aw_changes, 0, "cycles in which the held address changed or fell");
    check_eq(u_memory.bursts.size(), bursts_held, "bursts accepted with the address held");
    check_eq(rules_ready_low - ready_low, 0, "cycles with o_slot_tready low while the soft reset is held in its drain");
    rules_aw_watch = 1'b0;

    // hard reset, with an access phase and a slot beat in the first cycle after it
    before_records = records_valid();
    @(negedge clk);
    rst_n = 1'b0;
    hard_epoch++;
    first_burst = u_memory.bursts.size();
    u_memory.aw_stall = 1'b0;
    wait_cycles(2);
    feed_on = 1'b0;
    feed_q.delete();
    feed_beat = -1;
    u_slot_source.clear();
    wait_cycles(4);
    feed_silence(64);
    feed_on = 1'b1;
    ring_rd = 0;
    @(negedge clk);
    fork
      begin
        logic [31:0] value;
        logic        error;
        u_apb.read(REG_CTRL, value, error);
        check(value == 0 && !error, $sformatf(
              "CTRL read in the first cycle after the hard reset: 0x%08h, PSLVERR %0b", value, error));
      end
    join_none
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    @(posedge clk);
    check(psel && penable, "no APB access phase in the first cycle after the hard reset");
    check(slot_tvalid && slot_tready, "slot beat not taken in the first cycle after the hard reset");
    check(!awvalid && !wvalid, "AWVALID or WVALID in the first cycle after the hard reset");
    apb_idle();
    feed_wait_empty(1_000);

    for (int i = 0; i < RESET_VALUES; i++)
      reg_check(RESET_ADDR[i], 32'hFFFF_FFFF, RESET_VALUE[i], $sformatf(
                "register 0x%03h after the hard reset", RESET_ADDR[i]));
    check_eq(irq, 0, "o_irq after the hard reset");

    // traffic after the hard reset
    setup_ring(8);
    push_job(job);
    reg_write(REG_CTRL, CTRL_ENABLE);
    start_consumer();
    rules_feed_and_wait(frames, BEFORE, AFTER, AFTER, "after the hard reset");
    consumer_stop();
    check_sequence(hard_epoch, 0, AFTER, list);
    if (list.size() == AFTER)
      foreach (list[i])
        check_decoded(list[i], frames[BEFORE + i], job, i, $sformatf("seq %0d after the hard reset", i));
    check_sequence(0, 0, before_records, list);
    foreach (list[i])
      check_decoded(list[i], frames[i], job, i, $sformatf("seq %0d before the soft reset", i));
    free_frames(frames);
  endtask

  // SYNC_CFG.LOSS_COUNT at 0, which acts as 1: one missed marker drops lock
  task automatic test_loss_zero();
    localparam int MODE = MODE_M16;
    localparam int FRAMES = 6;
    localparam int BURST_FIRST = 8;
    localparam int BURST_AFTER_MARKER = 40;
    localparam int MISSED = 2;
    int          state[FRAMES] = '{1, 2, 0, 1, 2, 2};
    top_frame    frames[$];
    top_frame    expected[$];
    int          kinds[$];
    top_record   list[$];
    job_t        job;
    int          period;
    int          marker;
    int unsigned count;
    period = frame_beats(MODE);
    marker = marker_beats(MODE);
    u_watchdog.set_limit(64'(FRAMES + 3) * 64'(period) + 200_000);
    job = make_job(8'hC5, 3, 1, 16, 40, 0, MODE);

    for (int i = 0; i < FRAMES; i++) begin
      frames.push_back(new_frame(seed * 100 + i, 0, 0, MODE));
      if (i == MISSED) begin
        erase_beats(frames[i].h, BURST_FIRST, marker + BURST_AFTER_MARKER);
        check(marker_hits(frames[i]) < lock_threshold(MODE), "input: marker still hit under the burst");
      end else begin
        expected.push_back(frames[i]);
        kinds.push_back(SYNC_RECORD_SENT);
      end
      feed_frame(frames[i].h);
    end

    axi_random(100, 0, 0);
    u_slot_source.gap_percent = 0;
    setup_ring(16);
    reg_write(REG_SYNC_CFG, 32'h0);
    reg_check(REG_SYNC_CFG, 32'hFFFF_FFFF, 0, "SYNC_CFG read back");
    push_job(job);
    reg_write(REG_IRQ_STATUS, 32'h1FFF);
    reg_write(REG_CTRL, CTRL_ENABLE);
    fork
      ring_consumer();
    join_none
    start_consumer();
    sync_poll_start();
    feed_on = 1'b1;

    for (int i = 0; i < FRAMES; i++) begin
      string what;
      what = $sformatf("frame %0d", i);
      sync_wait_item_beat(i, marker + LOCK_LATENCY + 64, 3 * period, what);
      reg_check(REG_STATUS, 32'h3, state[i], $sformatf("%s: STATUS.SYNC %s expected", what,
                                                       sync_state_name(state[i])));
      reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, (i >= MISSED) ? 1 : 0, $sformatf(
                "%s: CNT_LOCK_LOSS", what));
      reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_LOSS), (i >= MISSED) ? 32'(1 << IRQ_LOSS) : 0,
                $sformatf("%s: IRQ_STATUS.LOSS", what));
      reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, (i >= 4) ? 2 : ((i >= 1) ? 1 : 0), $sformatf(
                "%s: CNT_LOCK", what));
    end
    sync_poll_stop();
    check(sync_state_trace() == "SEARCH VERIFY LOCK SEARCH VERIFY LOCK", $sformatf(
          "STATUS.SYNC went %s", sync_state_trace()));

    feed_wait_empty(2 * period);
    drain_records(200_000, count);
    consumer_stop();
    check_sequence(0, 0, count, list);
    sync_check_records(list, kinds, expected, frames, job, "loss count 0");
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, "CNT_DROP_CW");
    free_frames(frames);
  endtask

  // bursts outstanding on the AXI port, from the address handshake to the response, in every test
  int unsigned rules_outstanding = 0;
  int unsigned rules_outstanding_max = 0;
  bit          rules_outstanding_failed = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      rules_outstanding = 0;
    end else begin
      if (awvalid && awready) rules_outstanding++;
      if (bvalid && bready) begin
        if (rules_outstanding == 0) fail("axi: response with no burst outstanding");
        else rules_outstanding--;
      end
      if (rules_outstanding > rules_outstanding_max) rules_outstanding_max = rules_outstanding;
      if (rules_outstanding > AXI_MAX_BURSTS && !rules_outstanding_failed) begin
        rules_outstanding_failed = 1'b1;
        fail($sformatf("axi: %0d bursts outstanding in cycle %0d", rules_outstanding, cycle));
      end
    end
  end

  final $display("axi: at most %0d bursts outstanding", rules_outstanding_max);

  // the block ignores i_apb_pprot and i_m_bid, so every test drives them with noise
  logic [31:0] rules_noise = 32'h7A5C_0E31;
  logic [ 2:0] rules_pprot_noise = '0;
  logic [ 3:0] rules_bid_noise = '0;

  always @(posedge clk) begin
    rules_noise = rng_next(rules_noise);
    rules_pprot_noise <= rules_noise[2:0];
    rules_bid_noise   <= rules_noise[11:8];
  end

  initial begin
    force pprot = rules_pprot_noise;
    force bid = rules_bid_noise;
  end

  // sync before the first push after the hard reset follows JOB_CFG.MODE at its reset value
  task automatic test_sync_reset();
    localparam int unsigned FRAMES = 6;
    localparam int unsigned PUSH_FRAME = 2;
    top_frame    frames[$];
    top_record   list  [$];
    job_t        job;
    int          period;
    int          marker;
    logic [31:0] data;
    u_watchdog.set_limit(200_000);
    period = frame_beats(MODE_M16);
    marker = marker_beats(MODE_M16);

    job = make_job(8'hB5, 4, 1, 16, 40, 0);
    for (int i = 0; i < FRAMES; i++) frames.push_back(new_frame(seed * 100 + i, 0, 0));
    axi_random(100, 0, 0);
    u_slot_source.gap_percent = 0;
    reg_check(REG_JOB_CFG, 32'hFFFF_FFFF, 32'h0000_0820, "JOB_CFG after the hard reset");
    reg_check(REG_STATUS, 32'h3, SYNC_SEARCH, "STATUS.SYNC after the hard reset");
    setup_ring(16);
    foreach (frames[i]) feed_frame(frames[i].h);
    plan_frame_ends(frames, 0, FRAMES);
    feed_on = 1'b1;

    // markers of M = 16 with the queue empty
    wait_cycles(marker + LOCK_LATENCY + 64);
    reg_check(REG_STATUS, 32'h3, 1, "STATUS.SYNC after the first marker, before any push");
    wait_frame_end(0);
    wait_cycles(marker + LOCK_LATENCY + 64);
    reg_check(REG_STATUS, 32'h3, SYNC_LOCK, "STATUS.SYNC after the second marker, before any push");
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 1, "CNT_LOCK before any push");
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_LOCK), 32'(1 << IRQ_LOCK), "IRQ_STATUS.LOCK before any push");
    reg_check(REG_NEXT_SEQ, 32'hFFFF, 0, "NEXT_SEQ before any push");
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, "CNT_DROP_CW before any push");

    // a job of the same order takes the next codeword without a restart
    wait_frame_end(PUSH_FRAME - 1);
    wait_cycles(period / 2);
    push_job(job);
    reg_write(REG_CTRL, CTRL_ENABLE);
    fork
      ring_consumer();
    join_none
    start_consumer();
    feed_wait_empty(5 * period);
    wait_records(FRAMES - PUSH_FRAME - 1, 100_000, "sync-reset");
    wait_cycles(1_000);
    consumer_stop();
    check_sequence(0, 0, FRAMES - PUSH_FRAME - 1, list);
    if (list.size() == FRAMES - PUSH_FRAME - 1)
      foreach (list[i])
        check_decoded(list[i], frames[PUSH_FRAME + 1 + i], job, i, $sformatf("seq %0d", i));
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 1, "CNT_LOCK at the end");
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 0, "CNT_LOCK_LOSS at the end");
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, "CNT_DROP_CW at the end");
    reg_read(REG_IRQ_STATUS, data);
    check_eq(data[IRQ_LOSS], 0, "IRQ_STATUS.LOSS at the end");
    free_frames(frames);
  endtask

  // injection arms of the two memories are independent: a later arm of one memory leaves the
  // other's arm and its DOUBLE setting as they were
  task automatic test_inj_own();
    localparam int unsigned FRAMES = 4;
    top_frame        frames[$];
    top_record       list  [$];
    job_t            job;
    logic     [31:0] counts[4];
    logic     [31:0] counts_now[4];
    u_watchdog.set_limit(300_000);

    job = make_job(8'hA7, 4, 1, 16, 40, 0);
    for (int i = 0; i < FRAMES; i++) begin
      frames.push_back(new_frame(seed * 100 + i, 0, 0));
      frames[i].decode(job);
      check(frames[i].iters == 1 && frames[i].crc, "input: clean frame not passing at iteration 1");
    end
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
    rules_feed_and_wait(frames, 0, 2, 2, "lock");
    rules_ecc_counters(counts);
    foreach (counts[i]) check_eq(counts[i], 0, $sformatf("ECC counter %0d before the arms", i));

    // a single arm of the extrinsic memory, then one of the channel store
    reg_write(REG_INJ_CMD, INJ_EXTR);
    reg_write(REG_INJ_CMD, INJ_CHSTORE);
    rules_feed_and_wait(frames, 2, 1, 3, "two single arms");
    rules_ecc_counters(counts_now);
    check(counts_now[0] > counts[0], "two single arms: CNT_CH_SEC unchanged");
    check_eq(counts_now[1], 0, "two single arms: CNT_CH_DED");
    check(counts_now[2] > counts[2], "two single arms: CNT_EXT_SEC unchanged, the extrinsic arm was lost");
    check_eq(counts_now[3], 0, "two single arms: CNT_EXT_DED");
    counts = counts_now;

    // a double arm of the extrinsic memory, then a single arm of the channel store
    reg_write(REG_INJ_CMD, INJ_EXTR | INJ_DOUBLE);
    reg_write(REG_INJ_CMD, INJ_CHSTORE);
    rules_feed_and_wait(frames, 3, 1, 4, "double and single arm");
    rules_ecc_counters(counts_now);
    check(counts_now[0] > counts[0], "double and single arm: CNT_CH_SEC unchanged");
    check_eq(counts_now[1], 0, "double and single arm: CNT_CH_DED");
    check_eq(counts_now[2], counts[2], "double and single arm: CNT_EXT_SEC");
    check(counts_now[3] != 0, "double and single arm: CNT_EXT_DED is 0, the extrinsic double arm was lost");
    consumer_stop();

    check_sequence(0, 0, FRAMES, list);
    if (list.size() == FRAMES) begin
      check_decoded(list[0], frames[0], job, 0, "seq 0");
      check_decoded(list[1], frames[1], job, 1, "seq 1");
      check_decoded_sec(list[2], frames[2], job, 2, "seq 2 (two single arms)");
      check(list[3].flag(F_ECC_DED) && list[3].flag(F_ECC_SEC) && !list[3].flag(F_GOOD),
            $sformatf("seq 3 (double and single arm): FLAGS 0x%03h, expected ECC_DED and ECC_SEC without GOOD",
                      list[3].flags()));
    end
    free_frames(frames);
  endtask

  // STATUS.BUSY stays 0 while a codeword fills or waits in the channel store, and is 1 while
  // one is decoded
  task automatic rules_busy_during(input longint unsigned upto_beats, input string what);
    logic [31:0] data;
    int unsigned reads;
    reads = 0;
    while (slot_beats < upto_beats) begin
      reg_read(REG_STATUS, data);
      if (slot_beats >= upto_beats) break;
      check_eq(data[4], 0, $sformatf("%s: STATUS.BUSY at slot beat %0d", what, slot_beats));
      reads++;
    end
    $display("%0d: %s, %0d reads of STATUS.BUSY", cycle, what, reads);
    check(reads > 100, $sformatf("%s: too few reads of STATUS", what));
  endtask

  task automatic test_busy_fill();
    localparam int unsigned FRAMES = 3;
    localparam int unsigned MARGIN = 4;
    top_frame        frames[$];
    top_record       list  [$];
    job_t            job;
    int              period;
    int              marker;
    longint unsigned base;
    u_watchdog.set_limit(300_000);
    period = frame_beats(MODE_M16);
    marker = marker_beats(MODE_M16);

    job = make_job(8'hB7, 4, 1, 16, 40, 0);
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

    // a provisional codeword that waits for VERIFY, then the first codeword in LOCK
    base = slot_beats;
    feed_frame(frames[0].h);
    feed_frame(frames[1].h);
    feed_on = 1'b1;
    rules_busy_during(base + period + marker - MARGIN, "provisional codeword filling and waiting");
    reg_wait(REG_STATUS, 32'h10, 32'h10, 20_000, "STATUS.BUSY while the first codeword decodes");
    feed_wait_empty(2 * period);
    wait_records(2, 100_000, "busy-fill");
    reg_wait(REG_STATUS, 32'h10, 0, 20_000, "STATUS.BUSY after two records");

    // a codeword filling in LOCK with nothing decoded
    base = slot_beats;
    feed_frame(frames[2].h);
    rules_busy_during(base + period - MARGIN, "codeword filling in LOCK");
    reg_wait(REG_STATUS, 32'h10, 32'h10, 20_000, "STATUS.BUSY while the third codeword decodes");
    feed_wait_empty(period);
    wait_records(3, 100_000, "busy-fill");
    consumer_stop();
    reg_wait(REG_CNT_RECORDS, 32'hFFFF_FFFF, 3, 20_000, "CNT_RECORDS after three records");
    reg_check(REG_STATUS, 32'h10, 0, "STATUS.BUSY at the end");

    check_sequence(0, 0, FRAMES, list);
    if (list.size() == FRAMES)
      foreach (list[i]) check_decoded(list[i], frames[i], job, i, $sformatf("seq %0d", i));
    free_frames(frames);
  endtask

  // encoder at a soft reset: a frame whose TLAST was taken is lost with its codeword, the next
  // frame is encoded whole, and its first beat is taken in the first cycle after the reset
  task automatic rules_soft_user_beat(input top_frame next, input string what);
    int unsigned     low;
    longint unsigned start;
    fork
      reg_write(REG_CTRL, CTRL_SOFT_RESET);
    join_none
    start = cycle;
    do @(negedge clk); while (slot_tready && cycle - start < 20_000);
    check(!slot_tready, $sformatf("%s: datapath reset not seen at the slot input", what));
    u_data_source.push_bytes(next.user);
    low = 0;
    while (!slot_tready && low < 100) begin
      check(!data_tready, $sformatf("%s: o_data_tready high during the datapath reset", what));
      low++;
      @(negedge clk);
    end
    check_eq(low, DP_RESET_CYCLES, $sformatf("%s: cycles of the datapath reset", what));
    check(data_tready, $sformatf("%s: o_data_tready low in the first cycle after the datapath reset", what));
    check(data_tvalid, $sformatf("%s: no user beat on offer in the first cycle after the datapath reset", what));
    apb_idle();
    reg_wait(REG_CTRL, CTRL_SOFT_RESET, 0, 20_000, $sformatf("%s: CTRL.SOFT_RESET cleared", what));
    reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_SOFT_DONE));
  endtask

  task automatic rules_expect_tx(input top_frame frame);
    check_eq(tx_wrong_beats, 0, "tx: beats of the frame cut by the soft reset differing from the model");
    tx_expected.delete();
    tx_expected.push_back(frame);
    tx_beat = 0;
    tx_wrong_beats = 0;
  endtask

  task automatic rules_wait_tx_frames(input longint unsigned count, input string what);
    longint unsigned start;
    start = cycle;
    while (tx_frames_checked < count && cycle - start < 40_000) @(posedge clk);
    check(tx_frames_checked >= count, $sformatf("%s: encoded frame not seen in time", what));
  endtask

  task automatic test_enc_soft();
    localparam int unsigned USER = 4;
    localparam int unsigned CUT_BEAT = 1_000;
    top_frame        user[USER];
    int              period;
    longint unsigned start;
    longint unsigned seen;
    u_watchdog.set_limit(200_000);
    period = frame_beats(MODE_M16);
    for (int i = 0; i < USER; i++) user[i] = new_frame(seed * 100 + i, 0, 0);
    set_encoder(MODE_M16, RATE_12);
    reg_write(REG_IRQ_STATUS, 32'h1FFF);

    // soft reset just after the TLAST
    send_user_frame(user[0]);
    start = cycle;
    while (u_data_source.frames_sent == 0 && cycle - start < 20_000) @(posedge clk);
    check(u_data_source.frames_sent == 1, "first user frame not taken");
    $display("%0d: first frame taken, %0d encoded beats out", cycle, tx_beats_seen);
    rules_soft_user_beat(user[1], "soft reset after the TLAST");
    $display("%0d: %0d encoded beats of the first frame out", cycle, tx_beats_seen);
    check(tx_beats_seen < period, "first frame's codeword sent whole");
    seen = tx_beats_seen;
    rules_expect_tx(user[1]);
    rules_wait_tx_frames(1, "frame after the first soft reset");
    wait_cycles(200);
    check_eq(tx_beats_seen - seen, period, "encoded beats after the first soft reset, second frame whole");
    reg_check(REG_CNT_ENC_FRAMES, 32'hFFFF_FFFF, 1, "CNT_ENC_FRAMES after the first soft reset");

    // soft reset while the codeword of a whole frame leaves
    send_user_frame(user[2]);
    start = cycle;
    while (!(tx_frames_checked == 1 && tx_beat >= CUT_BEAT) && cycle - start < 20_000) @(posedge clk);
    check(tx_beat >= CUT_BEAT, "third frame's codeword not on the output");
    rules_soft_user_beat(user[3], "soft reset during the output");
    $display("%0d: output cut at beat %0d of its frame", cycle, tx_beat);
    check(tx_beat < period, "cut frame sent whole");
    rules_expect_tx(user[3]);
    rules_wait_tx_frames(2, "frame after the second soft reset");
    wait_cycles(200);
    check_eq(tx_frames_checked, 2, "whole encoded frames");
    reg_check(REG_CNT_ENC_FRAMES, 32'hFFFF_FFFF, 2, "CNT_ENC_FRAMES at the end");
    reg_check(REG_CNT_ENC_LEN_ERR, 32'hFFFF_FFFF, 0, "CNT_ENC_LEN_ERR at the end");
    for (int i = 0; i < USER; i++) apz_m_free(user[i].h);
  endtask

  // write responses around a soft reset: one returned in the drain halts and counts until the
  // soft reset clears the halt, and one returned in the first cycle after the datapath reset is
  // discarded
  longint unsigned rules_dp_release = 0;
  longint unsigned rules_release_beats = 0;
  logic            rules_release_prev = 1'b1;

  always @(posedge clk) begin
    if (rst_n && slot_tready && !rules_release_prev) begin
      rules_dp_release = cycle;
      rules_release_beats = slot_beats;
    end
    rules_release_prev = !rst_n || slot_tready;
  end

  task automatic rules_soft_start(output logic [15:0] lost_upto);
    logic [31:0] data;
    reg_write(REG_CTRL, CTRL_ENABLE | CTRL_SOFT_RESET);
    reg_read(REG_NEXT_SEQ, data);
    lost_upto = data[15:0];
  endtask

  task automatic test_resp_drain();
    localparam int unsigned FRAMES = 16;
    top_frame        frames[$];
    top_record       list  [$];
    job_t            jobs  [$];
    int unsigned     lost_upto[$];
    int unsigned     held;
    int unsigned     marked;
    int unsigned     ready_low;
    int unsigned     count;
    longint unsigned release_cycle[2];
    longint unsigned release_beats[2];
    longint unsigned start;
    logic     [15:0] upto;
    logic     [31:0] data;
    u_watchdog.set_limit(600_000);

    for (int i = 0; i < FRAMES; i++) frames.push_back(new_frame(seed * 100 + i, 0, 0));
    for (int j = 0; j < 3; j++) jobs.push_back(make_job(8'(8'hD5 + j), 3, 1, 16, 40, 0));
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
    foreach (frames[i]) feed_frame(frames[i].h);
    feed_on = 1'b1;

    // responses held from a frame's first burst on, then its write data from the burst after it
    wait_records(2, 100_000, "before the first soft reset");
    push_job(jobs[1]);
    consumer_stop();
    u_memory.b_stall = 1'b1;
    held = u_memory.bursts.size();
    start = cycle;
    while (cycle - start < 100_000) begin
      while (held < u_memory.bursts.size() && u_memory.bursts[held].addr[10:0] != 11'd0) held++;
      if (held < u_memory.bursts.size() && u_memory.bursts[held].last_w_cycle != u_memory.NEVER) break;
      @(posedge clk);
    end
    u_memory.w_stall = 1'b1;
    check(held < u_memory.bursts.size(), "no frame burst written with its response held");
    start = cycle;
    while (!(awvalid || u_memory.bursts.size() > held + 1) && cycle - start < 2_000) @(posedge clk);
    check(awvalid || u_memory.bursts.size() > held + 1,
          "testbench: no burst raised behind the held one, so no write data is owed at the soft reset");

    // the held response returns as SLVERR while the drain waits for the write data
    ready_low = rules_ready_low;
    rules_soft_start(upto);
    lost_upto.push_back(upto);
    u_memory.bursts[held].resp = 2'b10;
    u_memory.b_stall = 1'b0;
    start = cycle;
    while (u_memory.bursts[held].b_cycle == u_memory.NEVER && cycle - start < 2_000) @(posedge clk);
    check(u_memory.bursts[held].b_cycle != u_memory.NEVER, "held response not returned");
    wait_cycles(8);
    check_eq(rules_ready_low - ready_low, 0, "testbench: datapath reset before the error response returned");
    reg_check(REG_CTRL, CTRL_SOFT_RESET, CTRL_SOFT_RESET, "CTRL.SOFT_RESET in the drain");
    reg_check(REG_CNT_AXI_ERROR, 32'hFFFF_FFFF, 1, "CNT_AXI_ERR after an error response in the drain");
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_AXI_ERROR), 32'(1 << IRQ_AXI_ERROR),
              "IRQ_STATUS.AXI_ERR after an error response in the drain");
    reg_check(REG_STATUS, 32'(1 << STATUS_HALTED), 32'(1 << STATUS_HALTED),
              "STATUS.HALTED after an error response in the drain");
    u_memory.w_stall = 1'b0;
    reg_wait(REG_CTRL, CTRL_SOFT_RESET, 0, 20_000, "CTRL.SOFT_RESET cleared");
    release_cycle[0] = rules_dp_release;
    release_beats[0] = rules_release_beats;
    reg_check(REG_STATUS, 32'(1 << STATUS_HALTED), 0, "STATUS.HALTED after the first soft reset");
    reg_check(REG_CNT_AXI_ERROR, 32'hFFFF_FFFF, 1, "CNT_AXI_ERR after the first soft reset");
    reg_write(REG_IRQ_STATUS, 32'h1FFF);
    start_consumer();

    // responses held again, and released for the first cycle after the next datapath reset
    wait_records(int'(upto) + 2, 200_000, "before the second soft reset");
    push_job(jobs[2]);
    consumer_stop();
    u_memory.b_stall = 1'b1;
    held = u_memory.bursts.size();
    start = cycle;
    while (!(held < u_memory.bursts.size() && u_memory.bursts[held].last_w_cycle != u_memory.NEVER) &&
           cycle - start < 100_000)
      @(posedge clk);
    check(held < u_memory.bursts.size(), "no burst written with its response held");
    fork
      begin
        rules_soft_start(upto);
        lost_upto.push_back(upto);
      end
    join_none
    start = cycle;
    do @(negedge clk); while (slot_tready && cycle - start < 20_000);
    check(!slot_tready, "second soft reset: datapath reset not seen");
    marked = 0;
    foreach (u_memory.bursts[i]) begin
      if (u_memory.bursts[i].b_cycle == u_memory.NEVER) begin
        u_memory.bursts[i].resp = 2'b11;
        marked++;
      end
    end
    repeat (DP_RESET_CYCLES - 1) @(negedge clk);
    check(!slot_tready, "second soft reset: datapath reset shorter than 4 cycles");
    u_memory.b_stall = 1'b0;
    @(negedge clk);
    check(slot_tready, "second soft reset: datapath reset longer than 4 cycles");
    check(bvalid && bready, "no write response in the first cycle after the datapath reset");
    $display("%0d: %0d owed responses returned as DECERR from the first cycle after the datapath reset",
             cycle, marked);
    apb_idle();
    reg_wait(REG_CTRL, CTRL_SOFT_RESET, 0, 20_000, "CTRL.SOFT_RESET cleared");
    release_cycle[1] = rules_dp_release;
    release_beats[1] = rules_release_beats;
    wait_cycles(200);
    reg_check(REG_CNT_AXI_ERROR, 32'hFFFF_FFFF, 1, "CNT_AXI_ERR after discarded responses");
    reg_check(REG_STATUS, 32'(1 << STATUS_HALTED), 0, "STATUS.HALTED after discarded responses");
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_AXI_ERROR), 0, "IRQ_STATUS.AXI_ERR after discarded responses");
    start_consumer();

    feed_wait_empty(300_000);
    drain_records(300_000, count);
    consumer_stop();
    check_sequence(0, 0, count, list);
    check_soft_window(list, release_cycle[0], release_cycle[1], lost_upto[0], lost_upto[1],
                      first_frame_from(release_beats[0]), frames, "first soft reset");
    check_soft_window(list, release_cycle[1], cycle, lost_upto[1], lost_upto[1],
                      first_frame_from(release_beats[1]), frames, "second soft reset");
    check_epochs(list, frames, jobs, lost_upto);
    reg_check(REG_CNT_RECORDS, 32'hFFFF_FFFF, count, "CNT_RECORDS");
    reg_check(REG_CNT_BRESP_LATE, 32'hFFFF_FFFF, 0, "CNT_BRESP_TIMEOUT");
    free_frames(frames);
  endtask

  // RING_BASE and RING_ENTRIES changed while the ring is empty, to a base above 4 GiB
  task automatic test_ring_move();
    localparam int unsigned BEFORE = 3;
    localparam int unsigned AFTER = 5;
    localparam int unsigned OLD_ENTRIES = 4;
    localparam int unsigned NEW_ENTRIES = 6;
    localparam longint unsigned NEW_BASE = 64'h12_3456_8800;
    top_frame        frames[$];
    top_record       list  [$];
    job_t            job;
    int unsigned     first;
    int unsigned     outside;
    u_watchdog.set_limit(300_000);

    job = make_job(8'hE3, 4, 1, 16, 40, 0);
    for (int i = 0; i < BEFORE + AFTER; i++) frames.push_back(new_frame(seed * 100 + i, 0, 0));
    axi_random(80, 20, 40);
    u_slot_source.gap_percent = 0;
    setup_ring(OLD_ENTRIES);
    push_job(job);
    reg_write(REG_IRQ_STATUS, 32'h1FFF);
    reg_write(REG_CTRL, CTRL_ENABLE);
    fork
      ring_consumer();
    join_none
    start_consumer();
    rules_feed_and_wait(frames, 0, BEFORE, BEFORE, "old ring");

    // the ring emptied, with no record pending, and moved
    consumer_stop();
    reg_check(REG_RING_WR_IDX, 32'hFFFF_FFFF, BEFORE, "RING_WR_IDX before the move");
    reg_write(REG_RING_RD_IDX, BEFORE);
    ring_rd = BEFORE;
    reg_check(REG_STATUS, 32'h10, 0, "STATUS.BUSY before the move");
    first = u_memory.bursts.size();
    ring_base = NEW_BASE;
    ring_entries = NEW_ENTRIES;
    reg_write(REG_RING_BASE_LO, 32'(NEW_BASE) | 32'h7FF);
    reg_write(REG_RING_BASE_HI, 32'(NEW_BASE >> 32));
    reg_write(REG_RING_ENTRIES, NEW_ENTRIES);
    reg_check(REG_RING_BASE_LO, 32'hFFFF_FFFF, 32'(NEW_BASE), "RING_BASE_LO read back");
    reg_check(REG_RING_BASE_HI, 32'hFFFF_FFFF, 32'(NEW_BASE >> 32), "RING_BASE_HI read back");
    reg_check(REG_RING_WR_IDX, 32'hFFFF_FFFF, BEFORE, "RING_WR_IDX after the move");
    start_consumer();
    rules_feed_and_wait(frames, BEFORE, AFTER, BEFORE + AFTER, "new ring");
    consumer_stop();

    outside = 0;
    for (int i = first; i < u_memory.bursts.size(); i++)
      if (u_memory.bursts[i].addr < NEW_BASE ||
          u_memory.bursts[i].addr >= NEW_BASE + NEW_ENTRIES * ENTRY_BYTES) outside++;
    check(u_memory.bursts.size() > first, "no burst after the move");
    check_eq(outside, 0, "bursts after the move outside the new ring");
    check_sequence(0, 0, BEFORE + AFTER, list);
    if (list.size() == BEFORE + AFTER) begin
      foreach (list[i]) begin
        check_eq(list[i].entry, (i < BEFORE) ? i : i % NEW_ENTRIES, $sformatf("seq %0d: ring entry", i));
        check_decoded(list[i], frames[i], job, i, $sformatf("seq %0d", i));
      end
    end
    reg_check(REG_RING_WR_IDX, 32'hFFFF_FFFF, (BEFORE + AFTER) % NEW_ENTRIES, "RING_WR_IDX at the end");
    free_frames(frames);
  endtask

  // CTRL.ENABLE cleared in the cycle of a codeword's commit, which is still accepted, and one cycle
  // before it, which is not. A commit in cycle c shows in NEXT_SEQ from cycle c + 1, so the commit
  // cycle is found from reads of NEXT_SEQ on earlier codewords, each at another read phase.
  int              rules_commit_low = -1_000_000;
  int              rules_commit_high = 1_000_000;

  task automatic rules_measure_commit(input int frame, input int phase);
    longint unsigned first_beat;
    longint unsigned old_access;
    longint unsigned new_access;
    logic     [31:0] previous;
    logic     [31:0] data;
    int unsigned     reads;
    while (slot_taken + 40 < frame_end_beat[frame-1]) @(posedge clk);
    reg_read(REG_NEXT_SEQ, previous);
    wait_cycles(phase);
    apb_log.delete();
    apb_log_on = 1'b1;
    reads = 0;
    do begin
      reg_read(REG_NEXT_SEQ, data);
      reads++;
    end while (data == previous && reads < 200);
    apb_log_on = 1'b0;
    wait_frame_end(frame - 1);
    first_beat = frame_end_cycle[frame-1] + 1;
    old_access = 0;
    new_access = 0;
    foreach (apb_log[i]) begin
      if (apb_log[i].write || apb_log[i].addr != REG_NEXT_SEQ) continue;
      if (apb_log[i].data == previous) old_access = apb_log[i].cycle;
      else if (new_access == 0) new_access = apb_log[i].cycle;
    end
    check(old_access != 0 && new_access != 0, $sformatf("frame %0d: commit not bracketed by reads", frame));
    if (old_access != 0 && new_access != 0) begin
      int low;
      int high;
      low = int'(longint'(old_access) - 1 - longint'(first_beat));
      high = int'(longint'(new_access) - 2 - longint'(first_beat));
      $display("frame %0d: commit %0d to %0d cycles after the first beat", frame, low, high);
      if (low > rules_commit_low) rules_commit_low = low;
      if (high < rules_commit_high) rules_commit_high = high;
    end
  endtask

  // CTRL written with its access phase in a given cycle, with the APB idle
  task automatic rules_ctrl_at(input longint unsigned access, input logic [31:0] value);
    apb_idle();
    check(cycle + 4 < access, "testbench: CTRL write placed too late");
    while (cycle + 3 < access) @(negedge clk);
    fork
      begin
        logic slverr;
        u_apb.write(REG_CTRL, value, 4'hF, slverr);
      end
    join_none
    @(negedge clk);
    apb_idle();
    check_eq(rules_ctrl_access, access, "testbench: access phase of the CTRL write");
  endtask

  task automatic test_enable_commit();
    localparam int FRAMES = 12;
    localparam int IN_CYCLE = 6;
    localparam int BEFORE = 8;
    int          accepted[$];
    top_frame    frames[$];
    top_record   list  [$];
    job_t        job;
    int          period;
    int unsigned latency;
    u_watchdog.set_limit(300_000);
    period = frame_beats(MODE_M16);

    job = make_job(8'hC7, 3, 1, 16, 40, 0);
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

    // the commit cycle from three read phases
    for (int k = 2; k < 5; k++) rules_measure_commit(k, k - 2);
    $display("commit %0d to %0d cycles after the first beat", rules_commit_low, rules_commit_high);
    check_eq(rules_commit_high, rules_commit_low, "commit cycle not found exactly or not the same for every codeword");
    check_eq(rules_commit_low, marker_beats(MODE_M16) + 4, "commit cycle against the first beat after the marker");
    latency = rules_commit_low;

    // cleared in the commit cycle of frame IN_CYCLE, set again in mid-codeword
    wait_frame_end(IN_CYCLE - 2);
    rules_ctrl_at(frame_end_cycle[IN_CYCLE-2] + 1 + period + latency, 0);
    wait_frame_end(IN_CYCLE - 1);
    check_eq(frame_end_cycle[IN_CYCLE-1] + 1 + latency, rules_ctrl_access,
             "testbench: write not in the commit cycle of its frame");
    wait_cycles(period / 2);
    reg_check(REG_NEXT_SEQ, 32'hFFFF, IN_CYCLE + 1, "NEXT_SEQ after a clear in the commit cycle");
    reg_write(REG_CTRL, CTRL_ENABLE);

    // cleared one cycle before the commit of frame BEFORE
    wait_frame_end(BEFORE - 2);
    rules_ctrl_at(frame_end_cycle[BEFORE-2] + 1 + period + latency - 1, 0);
    wait_frame_end(BEFORE - 1);
    check_eq(frame_end_cycle[BEFORE-1] + latency, rules_ctrl_access,
             "testbench: write not one cycle before the commit of its frame");
    wait_cycles(period / 2);
    reg_check(REG_NEXT_SEQ, 32'hFFFF, BEFORE, "NEXT_SEQ after a clear one cycle before the commit");
    reg_write(REG_CTRL, CTRL_ENABLE);

    fork
      ring_consumer();
    join_none
    start_consumer();
    feed_wait_empty(5 * period);
    for (int i = 0; i < FRAMES; i++) if (i != BEFORE) accepted.push_back(i);
    wait_records(accepted.size(), 100_000, "enable-commit");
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
