  // write bursts outstanding at the AXI port, counted at each edge before its handshakes, and the
  // addresses raised while the limit is reached
  localparam logic [1:0] BURST_SLVERR = 2'b10;
  localparam logic [1:0] BURST_DECERR = 2'b11;

  bit          burst_watch = 1'b0;
  int unsigned burst_owed = 0;
  int unsigned burst_owed_max = 0;
  int unsigned burst_limit_cycles = 0;
  int unsigned burst_raised_at_limit = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      burst_owed = 0;
    end else begin
      if (burst_watch && burst_owed >= AXI_MAX_BURSTS) begin
        burst_limit_cycles++;
        if (awvalid && !(bvalid && bready)) begin
          if (burst_raised_at_limit == 0)
            $display("%0d: address 0x%0h raised with %0d bursts outstanding", cycle, awaddr,
                     burst_owed);
          burst_raised_at_limit++;
        end
      end
      if (awvalid && awready) burst_owed++;
      if (bvalid && bready && burst_owed != 0) burst_owed--;
      if (burst_watch && burst_owed > burst_owed_max) burst_owed_max = burst_owed;
    end
  end

  // lets exactly one held response through
  task automatic burst_release_one(input string what);
    longint unsigned sent;
    sent = u_memory.responses_sent;
    @(negedge clk);
    u_memory.b_stall = 1'b0;
    @(negedge clk);
    u_memory.b_stall = 1'b1;
    repeat (4) @(posedge clk);
    check_eq(u_memory.responses_sent, sent + 1, $sformatf("testbench: %s, responses let through", what));
  endtask

  // the oldest burst without its response, or the number of bursts when every one is answered
  function automatic int unsigned burst_oldest_owed();
    foreach (u_memory.bursts[i]) if (u_memory.bursts[i].b_cycle == u_memory.NEVER) return i;
    return u_memory.bursts.size();
  endfunction

  task automatic burst_counters_unchanged(input int unsigned records, input string what);
    reg_check(REG_CNT_RECORDS, 32'hFFFF_FFFF, records, $sformatf("%s: CNT_RECORDS", what));
    reg_check(REG_RING_WR_IDX, 32'hFFFF, records, $sformatf("%s: RING_WR_IDX", what));
    reg_check(REG_OLDEST_SEQ, 32'hFFFF, records, $sformatf("%s: OLDEST_SEQ", what));
    reg_check(REG_CNT_AXI_ERROR, 32'hFFFF_FFFF, 0, $sformatf("%s: CNT_AXI_ERR", what));
    reg_check(REG_STATUS, 32'(1 << STATUS_HALTED), 0, $sformatf("%s: STATUS.HALTED", what));
    check_eq(records_valid(), records, $sformatf("%s: records", what));
  endtask

  // Responses are held from the second record's frame on. Soft resets then leave them owed while
  // the DMA writes lost-to-reset records, one more burst after each reset, until eight bursts are
  // outstanding. A further reset at the limit must raise no address, and the responses then
  // return one at a time, the stale ones partly as errors, which are discarded.
  task automatic test_burst_limit();
    localparam logic [11:0] REG_BRESP_TIMEOUT = 12'h048;
    localparam int unsigned TIMEOUT = 50_000;
    localparam int unsigned BEFORE = 3;
    localparam int unsigned AFTER = 3;
    localparam int unsigned MAX_RESETS = 10;
    localparam int unsigned RAISE_WAIT = 2_000;
    localparam int unsigned RELEASE_GAP = 200;
    localparam int unsigned QUIET = 5_000;
    localparam int unsigned SILENCE = 400_000;
    top_frame        frames[$];
    top_record       list  [$];
    job_t            jobs  [2];
    int              period;
    int unsigned     held;
    int unsigned     frame_bursts;
    int unsigned     stale;
    int unsigned     resets;
    int unsigned     upto;
    int unsigned     count;
    int unsigned     lost;
    int unsigned     resumed;
    longint unsigned start;
    longint unsigned released;
    longint unsigned offset;
    longint unsigned hold;
    longint unsigned hold_max;
    logic     [31:0] data;
    u_watchdog.set_limit(600_000);

    period = layout(MODE_M16, RATE_23).frame_beats;
    for (int j = 0; j < 2; j++)
      jobs[j] = make_job(8'(8'hF1 + j), 3, 1, 16, 40, (j == 0) ? BEFORE : AFTER, MODE_M16, RATE_23);
    for (int i = 0; i < BEFORE + AFTER; i++)
      frames.push_back(new_frame(seed * 100 + i, 0, 0, MODE_M16, RATE_23));
    axi_random(100, 0, 0);
    u_slot_source.gap_percent = 0;
    setup_ring(16);
    reg_write(REG_BRESP_TIMEOUT, TIMEOUT);
    push_job(jobs[0]);
    reg_write(REG_IRQ_STATUS, 32'h1FFF);
    reg_write(REG_CTRL, CTRL_ENABLE);
    fork
      ring_consumer();
    join_none
    start_consumer();

    // the job takes exactly the three frames, and silence keeps a beat on offer at every reset
    for (int i = 0; i < BEFORE; i++) feed_frame(frames[i].h);
    feed_silence(SILENCE);
    feed_on = 1'b1;
    @(negedge clk);
    offset = cycle - u_memory.cycle;

    // every response held from the first frame burst of seq 1 on
    wait_records(1, 100_000, "first record");
    u_memory.b_stall = 1'b1;
    held = u_memory.bursts.size();
    burst_watch = 1'b1;
    $display("%0d: responses held from burst %0d on", cycle, held);
    while (feed_items_done < BEFORE) @(posedge clk);
    wait_cycles(period);
    consumer_stop();
    frame_bursts = 0;
    for (int i = held; i < u_memory.bursts.size(); i++) begin
      check(u_memory.bursts[i].b_cycle == u_memory.NEVER, $sformatf(
            "testbench: response of burst %0d not held", i));
      if (u_memory.bursts[i].addr >= ring_base + ENTRY_BYTES &&
          u_memory.bursts[i].addr < ring_base + ENTRY_BYTES + STATUS_OFFSET)
        frame_bursts++;
      check(u_memory.bursts[i].addr != ring_base + ENTRY_BYTES + STATUS_OFFSET,
            "seq 1: status record issued with its frame responses held");
    end
    $display("%0d: %0d bursts outstanding with the responses held, %0d of them frame bursts of seq 1",
             cycle, burst_owed, frame_bursts);
    check_eq(burst_owed, u_memory.bursts.size() - held, "bursts outstanding against the bursts held");
    check(burst_owed != 0, "no burst outstanding with the responses held");
    reg_check(REG_NEXT_SEQ, 32'hFFFF, BEFORE, "NEXT_SEQ with the responses held");
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, "CNT_DROP_CW with the responses held");
    burst_counters_unchanged(1, "responses held");

    // each soft reset leaves the owed responses and adds the lost-to-reset record of seq 1
    dp_watch = 1'b1;
    resets = 0;
    while (burst_owed < AXI_MAX_BURSTS && resets < MAX_RESETS) begin
      int unsigned owed_before;
      owed_before = burst_owed;
      soft_reset_now(upto);
      resets++;
      check_eq(upto, BEFORE, $sformatf("soft reset %0d: LOST_UPTO", resets));
      start = cycle;
      while (burst_owed <= owed_before && cycle - start < RAISE_WAIT) @(posedge clk);
      $display("%0d: soft reset %0d, %0d bursts outstanding", cycle, resets, burst_owed);
      if (burst_owed <= owed_before) break;
      check_eq(u_memory.bursts[$].addr, ring_base + ENTRY_BYTES + STATUS_OFFSET, $sformatf(
               "soft reset %0d: address of the burst raised after it", resets));
      check_eq(u_memory.bursts[$].len, 1, $sformatf("soft reset %0d: AWLEN of the status burst", resets));
      wait_cycles(50);
    end
    check_eq(burst_owed, AXI_MAX_BURSTS, "bursts outstanding after the soft resets (the limit not reached)");
    check_eq(burst_owed_max, AXI_MAX_BURSTS, "largest count of bursts outstanding");
    burst_counters_unchanged(1, "at the limit");

    // a reset at the limit: the lost-to-reset record waits for a response
    soft_reset_now(upto);
    resets++;
    check_eq(upto, BEFORE, "soft reset at the limit: LOST_UPTO");
    stale = u_memory.bursts.size();
    wait_cycles(QUIET);
    check_eq(u_memory.bursts.size(), stale, "bursts accepted after a soft reset at the limit");
    check_eq(burst_owed, AXI_MAX_BURSTS, "bursts outstanding after a soft reset at the limit");
    check_eq(burst_raised_at_limit, 0, "cycles with an address raised while 8 bursts were outstanding");
    check(burst_limit_cycles > QUIET, "testbench: too few cycles at the limit");
    burst_counters_unchanged(1, "soft reset at the limit");
    reg_check(REG_NEXT_SEQ, 32'hFFFF, BEFORE, "NEXT_SEQ at the limit");

    // the owed responses of frame bursts alternate OKAY and SLVERR, those of status bursts DECERR
    for (int i = held; i < stale; i++) begin
      if (u_memory.bursts[i].addr[10:0] == 11'(STATUS_OFFSET)) u_memory.bursts[i].resp = BURST_DECERR;
      else u_memory.bursts[i].resp = ((i - held) % 2 == 0) ? 2'b00 : BURST_SLVERR;
    end

    // the first response lets the waiting record out, and the others take the count down
    reg_write(REG_IRQ_STATUS, 32'h1FFF);
    released = cycle;
    burst_release_one("first response at the limit");
    start = cycle;
    while (u_memory.bursts.size() == stale && cycle - start < RAISE_WAIT) @(posedge clk);
    check_eq(u_memory.bursts.size(), stale + 1, "bursts accepted after the first response at the limit");
    resumed = 0;
    if (u_memory.bursts.size() > stale) begin
      resumed = int'(u_memory.bursts[stale].aw_cycle + offset - released);
      $display("%0d: address raised %0d cycles after the first response at the limit", cycle, resumed);
      check_eq(u_memory.bursts[stale].addr, ring_base + ENTRY_BYTES + STATUS_OFFSET,
               "address of the burst after the first response at the limit");
    end
    wait_cycles(RELEASE_GAP);
    check_eq(burst_owed, AXI_MAX_BURSTS, "bursts outstanding after the first response at the limit");
    for (int k = 1; k < AXI_MAX_BURSTS; k++) begin
      burst_release_one($sformatf("owed response %0d", k));
      wait_cycles(RELEASE_GAP);
      check(burst_owed <= AXI_MAX_BURSTS - k, $sformatf(
            "%0d bursts outstanding after %0d more responses at the limit", burst_owed, k));
    end
    check_eq(burst_oldest_owed(), stale, "testbench: oldest burst owed after the stale responses");
    check_eq(burst_raised_at_limit, 0, "cycles with an address raised while 8 bursts were outstanding");
    burst_counters_unchanged(1, "stale responses discarded");
    reg_check(REG_IRQ_STATUS, 32'((1 << IRQ_AXI_ERROR) | (1 << IRQ_RECORD)), 0,
              "IRQ_STATUS.AXI_ERR and RECORD after stale responses");

    // an error on the record's own response halts the DMA
    for (int i = stale; i < u_memory.bursts.size(); i++) u_memory.bursts[i].resp = BURST_SLVERR;
    burst_release_one("error response on the lost-to-reset record");
    reg_wait(REG_STATUS, 32'(1 << STATUS_HALTED), 32'(1 << STATUS_HALTED), 2_000,
             "STATUS.HALTED after an error on the lost-to-reset record");
    reg_check(REG_CNT_AXI_ERROR, 32'hFFFF_FFFF, 1, "CNT_AXI_ERR after an error on the lost-to-reset record");
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_AXI_ERROR), 32'(1 << IRQ_AXI_ERROR),
              "IRQ_STATUS.AXI_ERR after an error on the lost-to-reset record");
    u_memory.b_stall = 1'b0;
    count = u_memory.bursts.size();
    wait_cycles(QUIET);
    check_eq(u_memory.bursts.size(), count, "bursts accepted while halted");
    check_eq(records_valid(), 1, "records written while halted");
    reg_check(REG_OLDEST_SEQ, 32'hFFFF, 1, "OLDEST_SEQ while halted");
    reg_check(REG_RING_WR_IDX, 32'hFFFF, 1, "RING_WR_IDX while halted");

    // the soft reset clears the halt and the lost-to-reset records go out
    soft_reset_now(upto);
    resets++;
    check_eq(upto, BEFORE, "soft reset after the halt: LOST_UPTO");
    reg_check(REG_STATUS, 32'(1 << STATUS_HALTED), 0, "STATUS.HALTED after the soft reset");
    wait_records(BEFORE, 20_000, "lost-to-reset records after the halt");
    reg_check(REG_CNT_AXI_ERROR, 32'hFFFF_FFFF, 1, "CNT_AXI_ERR after the soft reset");
    $display("%0d: %0d soft resets", cycle, resets);

    // the next job decodes as the model
    feed_stop();
    push_job(jobs[1]);
    start_consumer();
    for (int i = BEFORE; i < BEFORE + AFTER; i++) feed_frame(frames[i].h);
    feed_on = 1'b1;
    feed_wait_empty(100_000);
    drain_records(200_000, count);
    consumer_stop();
    burst_watch = 1'b0;

    check_eq(count, BEFORE + AFTER, "records at the end");
    check_sequence(0, 0, count, list);
    lost = 0;
    foreach (list[i]) begin
      string what;
      what = $sformatf("seq %0d", i);
      if (i == 0 || i >= BEFORE) begin
        check_decoded(list[i], frames[i], jobs[(i == 0) ? 0 : 1], i, what);
      end else begin
        check(list[i].flag(F_LOST_RESET), $sformatf("%s: not lost to the soft reset", what));
        lost++;
      end
    end
    check_eq(lost, BEFORE - 1, "lost-to-reset records");
    reg_check(REG_CNT_RECORDS, 32'hFFFF_FFFF, count, "CNT_RECORDS at the end");
    reg_check(REG_CNT_AXI_ERROR, 32'hFFFF_FFFF, 1, "CNT_AXI_ERR at the end");
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, "CNT_DROP_CW at the end");
    reg_check(REG_CNT_BRESP_LATE, 32'hFFFF_FFFF, 0, "CNT_BRESP_TIMEOUT at the end");
    reg_read(REG_IRQ_STATUS, data);
    check_eq(data[IRQ_RESPONSE_TIMEOUT], 0, "IRQ_STATUS.TIMEOUT at the end");

    // every hold stayed inside BRESP_TIMEOUT, so none of them may time out
    hold_max = 0;
    foreach (u_memory.bursts[i]) begin
      check(u_memory.bursts[i].b_cycle != u_memory.NEVER, $sformatf("burst %0d without a response", i));
      if (u_memory.bursts[i].b_cycle == u_memory.NEVER) continue;
      hold = u_memory.bursts[i].b_cycle - u_memory.bursts[i].last_w_cycle;
      if (hold > hold_max) hold_max = hold;
    end
    $display("longest hold %0d cycles from the last beat to the response, BRESP_TIMEOUT %0d", hold_max,
             TIMEOUT);
    check(hold_max <= TIMEOUT, "testbench: a response held past BRESP_TIMEOUT");
    $display("burst limit: at most %0d outstanding, %0d cycles at the limit, %0d soft resets", burst_owed_max,
             burst_limit_cycles, resets);
    free_frames(frames);
  endtask
