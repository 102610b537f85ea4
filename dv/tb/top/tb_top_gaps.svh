  // registers, fields and states read by these tests
  localparam logic [11:0] GAP_REG_BRESP_TIMEOUT = 12'h048;
  localparam logic [11:0] GAP_REG_MARKER_BEAT = 12'h088;
  localparam logic [11:0] GAP_REG_CNT_AXI_ERR = 12'h13C;
  localparam logic [11:0] GAP_REG_CNT_BRESP_TIMEOUT = 12'h140;
  localparam logic [31:0] GAP_STATUS_HALTED = 32'h20;
  localparam logic [31:0] GAP_MARKER_VALID = 32'h1_0000;
  localparam int unsigned GAP_IRQ_AXI_ERR = 8;
  localparam int unsigned GAP_IRQ_TIMEOUT = 9;
  localparam int unsigned GAP_FLAG_SYNC_LOST = 7;
  localparam int GAP_SEARCH = 0;
  localparam int GAP_VERIFY = 1;
  localparam int GAP_LOCK = 2;
  localparam int GAP_FLYWHEEL = 3;
  // offset of the last frame burst of a record at rate 1/2
  localparam logic [10:0] GAP_LAST_FRAME_BURST = 11'h300;

  localparam longint unsigned GAP_NEVER = 64'hFFFF_FFFF_FFFF_FFFF;

  // write channel at the AXI port: burst starts, beats by the cycle they were first offered, and
  // responses
  typedef struct {
    longint unsigned cycle;
    longint unsigned accepted;
    logic [39:0]     addr;
    logic [7:0]      len;
  } gap_aw_t;

  typedef struct {
    longint unsigned offered;
    longint unsigned accepted;
    logic [15:0]     strb;
    logic            last;
  } gap_w_t;

  typedef struct {
    longint unsigned cycle;
    logic [1:0]      resp;
  } gap_b_t;

  bit              gap_log_on = 1'b0;
  gap_aw_t         gap_aw                [$];
  gap_w_t          gap_w                 [$];
  gap_b_t          gap_b                 [$];
  longint unsigned gap_dp_start          [$];
  longint unsigned gap_dp_release        [$];
  logic            gap_aw_wait = 1'b0;
  logic            gap_w_wait = 1'b0;
  logic            gap_ready_prev = 1'b1;

  always @(posedge clk) begin
    if (rst_n) begin
      if (gap_log_on) begin
        if (awvalid && !gap_aw_wait) gap_aw.push_back('{cycle, GAP_NEVER, awaddr, awlen});
        if (awvalid && awready && gap_aw.size() != 0) gap_aw[$].accepted = cycle;
        if (wvalid && !gap_w_wait) gap_w.push_back('{cycle, GAP_NEVER, wstrb, wlast});
        if (wvalid && wready && gap_w.size() != 0) gap_w[$].accepted = cycle;
        if (bvalid && bready) gap_b.push_back('{cycle, bresp});
        if (!ap_tready[0] && gap_ready_prev) gap_dp_start.push_back(cycle);
        if (ap_tready[0] && !gap_ready_prev) gap_dp_release.push_back(cycle);
      end
      gap_aw_wait = awvalid && !awready;
      gap_w_wait = wvalid && !wready;
      gap_ready_prev = ap_tready[0];
    end else begin
      gap_aw_wait = 1'b0;
      gap_w_wait = 1'b0;
      gap_ready_prev = 1'b1;
    end
  end

  function automatic void gap_log_clear();
    gap_aw.delete();
    gap_w.delete();
    gap_b.delete();
    gap_dp_start.delete();
    gap_dp_release.delete();
  endfunction

  function automatic void gap_log_print(input longint unsigned from, input longint unsigned origin,
                                        input string what);
    $display("%s: events from cycle %0d, relative to %0d", what, from, origin);
    foreach (gap_aw[i])
    if (gap_aw[i].cycle >= from)
      $display(
          "  aw %0d addr 0x%0h len %0d",
          longint'(gap_aw[i].cycle) - longint'(origin),
          gap_aw[i].addr,
          gap_aw[i].len
      );
    foreach (gap_w[i])
    if (gap_w[i].offered >= from && gap_w[i].offered < origin + 16)
      $display(
          "  w offered %0d accepted %0d strb 0x%04h last %0b",
          longint'(gap_w[i].offered) - longint'(origin),
          (gap_w[i].accepted == GAP_NEVER) ? -1 : longint'(gap_w[i].accepted) - longint'(origin),
          gap_w[i].strb,
          gap_w[i].last
      );
    foreach (gap_b[i])
    if (gap_b[i].cycle >= from)
      $display("  b %0d resp %0d", longint'(gap_b[i].cycle) - longint'(origin), gap_b[i].resp);
    foreach (gap_dp_start[i])
    if (gap_dp_start[i] >= from)
      $display("  datapath reset %0d", longint'(gap_dp_start[i]) - longint'(origin));
    foreach (gap_dp_release[i])
    if (gap_dp_release[i] >= from)
      $display("  datapath release %0d", longint'(gap_dp_release[i]) - longint'(origin));
  endfunction

  // strobes of a write beat in normal operation, from the frame layout of the rate
  function automatic logic [15:0] gap_strobe(input logic [39:0] addr, input int unsigned beat,
                                             input int rate);
    int unsigned index;
    int unsigned beats;
    int unsigned tail;
    if (addr[10:0] == 11'(STATUS_OFFSET)) return 16'hFFFF;
    index = int'(addr[10:0]) / WRITE_BEAT_BYTES + beat;
    beats = (frame_bytes(rate) + WRITE_BEAT_BYTES - 1) / WRITE_BEAT_BYTES;
    tail  = frame_bytes(rate) - WRITE_BEAT_BYTES * (beats - 1);
    return (index == beats - 1) ? 16'((1 << tail) - 1) : 16'hFFFF;
  endfunction

  // The write channel logged since the last clear, up to cycle upto, against a halt from cycle
  // halt on: no burst starts from halt on, a beat first offered from halt on has its strobes
  // cleared and an earlier one has those of its place, and every burst started has all its beats
  // by upto, WLAST on its last one.
  function automatic void gap_check_halt(input longint unsigned halt, input longint unsigned upto,
                                         input int rate, input string what);
    int unsigned burst;
    int unsigned beat;
    int unsigned started;
    started = 0;
    foreach (gap_aw[i]) begin
      if (gap_aw[i].cycle >= upto) continue;
      started++;
      if (gap_aw[i].cycle >= halt)
        fail($sformatf(
             "%s: a burst to 0x%0h started %0d cycles after the halt cycle",
             what,
             gap_aw[i].addr,
             gap_aw[i].cycle - halt
             ));
    end
    burst = 0;
    beat  = 0;
    foreach (gap_w[i]) begin
      logic  [15:0] expected;
      string        where;
      if (gap_w[i].offered >= upto) break;
      if (burst >= started) begin
        fail($sformatf("%s: a write beat without an address", what));
        break;
      end
      where = $sformatf(
          "%s: beat %0d of the burst to 0x%0h, first offered %0d cycles from the halt cycle",
          what,
          beat,
          gap_aw[burst].addr,
          longint'(gap_w[i].offered) - longint'(halt)
      );
      expected = (gap_w[i].offered >= halt) ? 16'h0 : gap_strobe(gap_aw[burst].addr, beat, rate);
      check(gap_w[i].strb == expected, $sformatf(
            "%s: WSTRB 0x%04h, expected 0x%04h", where, gap_w[i].strb, expected));
      check_eq(gap_w[i].last, beat == gap_aw[burst].len, $sformatf("%s: WLAST", where));
      check(gap_w[i].accepted < upto, $sformatf("%s: not accepted in time", where));
      beat++;
      if (beat > gap_aw[burst].len) begin
        burst++;
        beat = 0;
      end
    end
    check(burst == started && beat == 0, $sformatf(
          "%s: %0d bursts started, the write beats of %0d complete", what, started, burst));
  endfunction

  // beats logged that were first offered in a cycle, and how many of them kept their strobes
  function automatic int unsigned gap_offered_at(input longint unsigned at,
                                                 output int unsigned kept);
    int unsigned n;
    n = 0;
    kept = 0;
    foreach (gap_w[i]) begin
      if (gap_w[i].offered != at) continue;
      n++;
      if (gap_w[i].strb != 0) kept++;
    end
    return n;
  endfunction

  function automatic bit gap_started_at(input longint unsigned at);
    foreach (gap_aw[i]) if (gap_aw[i].cycle == at) return 1'b1;
    return 1'b0;
  endfunction

  // Holds the write address channel once the records before the next one are written, so that
  // the next record's first address waits alone and the log starts with it.
  task automatic gap_hold_record(input int unsigned records, input string what);
    longint unsigned start;
    wait_records(records, 300_000, what);
    @(negedge clk);
    u_memory.aw_stall = 1'b1;
    gap_log_clear();
    start = cycle;
    while (!(gap_aw.size() != 0 && awvalid) && cycle - start < 300_000) @(negedge clk);
    wait_cycles(8);
    @(negedge clk);
    check(
        gap_aw.size() == 1 && awvalid && !awready && gap_aw[0].addr[10:0] == 11'd0 &&
          gap_w.size() == 0,
        $sformatf("testbench, %s: first address of the record not held alone", what));
  endtask

  // one address or one response taken in a given cycle, the channel held before and after it
  task automatic gap_pass_address(input longint unsigned handshake);
    @(negedge clk);
    while (cycle + 2 < handshake) @(negedge clk);
    u_memory.aw_stall = 1'b0;
    @(negedge clk);
    u_memory.aw_stall = 1'b1;
  endtask

  task automatic gap_pass_response(input longint unsigned handshake);
    @(negedge clk);
    while (cycle + 2 < handshake) @(negedge clk);
    u_memory.b_stall = 1'b0;
    @(negedge clk);
    u_memory.b_stall = 1'b1;
  endtask

  // WREADY low for a number of cycles from a given cycle on
  task automatic gap_hold_data(input longint unsigned from, input int unsigned cycles);
    @(negedge clk);
    while (cycle + 2 < from) @(negedge clk);
    u_memory.w_stall = 1'b1;
    while (cycle + 2 < from + cycles) @(negedge clk);
    u_memory.w_stall = 1'b0;
  endtask

  // registers read back to back while a flag stays set, each access kept in the APB log
  bit gap_poll_on = 1'b0;
  bit gap_poll_busy = 1'b0;

  task automatic gap_poll(input logic [11:0] first, input logic [11:0] second);
    logic [31:0] data;
    while (gap_poll_on) begin
      reg_read(first, data);
      reg_read(second, data);
    end
    gap_poll_busy = 1'b0;
  endtask

  task automatic gap_poll_start(input logic [11:0] first, input logic [11:0] second);
    apb_idle();
    apb_log.delete();
    apb_log_on = 1'b1;
    gap_poll_on = 1'b1;
    gap_poll_busy = 1'b1;
    fork
      gap_poll(first, second);
    join_none
  endtask

  task automatic gap_poll_stop();
    gap_poll_on = 1'b0;
    while (gap_poll_busy) @(posedge clk);
    apb_idle();
    apb_log_on = 1'b0;
  endtask

  // records of the soft-reset and halt tests: rounds of three frames, the last record of every
  // round after the first lost to the soft reset and the others decoded under the round's job
  function automatic void gap_check_rounds(ref top_frame frames[$], ref job_t jobs[$],
                                           input int unsigned rounds, input int unsigned per_round);
    top_record list[$];
    check_sequence(0, 0, rounds * per_round, list);
    foreach (list[i]) begin
      int unsigned round;
      string       what;
      round = i / per_round;
      what  = $sformatf("round %0d seq %0d", round, i);
      if (round != 0 && i % per_round == per_round - 1) begin
        check(list[i].flag(F_LOST_RESET), $sformatf(
              "%s: record held at the soft reset not lost to it", what));
      end else begin
        check_decoded(list[i], frames[i], jobs[(round == 0) ? 0 : round - 1], i, what);
        check(list[i].flag(F_GOOD), $sformatf("%s: clean codeword not good", what));
      end
    end
  endfunction

  // A soft reset (access phase A) against the calibrated start of a burst: the first address of a
  // record is held and let through in cycle X, which starts the next burst and the write data a
  // fixed number of cycles later, measured in the first round. The write is then placed three,
  // two and one cycle before that burst start, the last with WREADY low for six cycles from A + 2.
  task automatic test_gap_soft_halt();
    localparam int unsigned ROUNDS = 4;
    localparam int unsigned PER_ROUND = 3;
    localparam int unsigned HOLD = 6;
    top_frame               frames    [$];
    job_t                   jobs      [$];
    int                     start_lag;
    int                     beat_lag;
    int unsigned            edge_beats[3];
    int unsigned            edge_kept [3];
    longint unsigned        x;
    longint unsigned        access;
    logic            [31:0] data;
    u_watchdog.set_limit(1_000_000);

    for (int i = 0; i < ROUNDS * PER_ROUND; i++) frames.push_back(new_frame(seed * 100 + i, 0, 0));
    for (int r = 0; r < ROUNDS; r++) jobs.push_back(make_job(8'(8'h61 + r), 3, 1, 16, 40, 0));
    axi_random(100, 0, 0);
    u_slot_source.gap_percent = 0;
    setup_ring(16);
    push_job(jobs[0]);
    reg_write(REG_IRQ_STATUS, 32'h3FFF);
    reg_write(REG_CTRL, CTRL_ENABLE);
    gap_log_on = 1'b1;
    feed_on = 1'b1;
    start_lag = -1;
    beat_lag = -1;
    edge_beats = '{0, 0, 0};
    edge_kept = '{0, 0, 0};

    for (int r = 0; r < ROUNDS; r++) begin
      string       what;
      int unsigned kept;
      what = (r == 0) ? "calibration" :
          $sformatf("soft-reset write %0d cycles before the burst start", 4 - r);
      for (int i = 0; i < PER_ROUND; i++) feed_frame(frames[r*PER_ROUND+i].h);
      gap_hold_record(r * PER_ROUND + PER_ROUND - 1, what);
      if (r != 0) push_job(jobs[r]);
      x = cycle + 12;

      // the lags after the handshake in cycle X
      if (r == 0) begin
        gap_pass_address(x);
        wait_cycles(40);
        check(gap_aw.size() == 2 && gap_aw[0].accepted == x && gap_w.size() != 0, $sformatf(
              "testbench, %s: one burst started behind the first address", what));
        if (gap_aw.size() >= 2 && gap_w.size() != 0) begin
          start_lag = int'(gap_aw[1].cycle - x);
          beat_lag  = int'(gap_w[0].offered - x);
        end
        $display(
            "%0d: %s: next burst %0d and first write beat %0d cycles after the address handshake",
            cycle, what, start_lag, beat_lag);
        check(start_lag > 0 && beat_lag > 0, "testbench: calibration lags");
        @(negedge clk);
        u_memory.aw_stall = 1'b0;
        continue;
      end

      // the write 4 - r cycles before the calibrated burst start
      access = x + longint'(start_lag) - 4 + r;
      fork
        gap_pass_address(x);
        collide_write_at(REG_CTRL, CTRL_ENABLE | CTRL_SOFT_RESET, access, what);
        if (r == ROUNDS - 1) gap_hold_data(access + 2, HOLD);
      join
      collide_settle(what);
      wait_cycles(30);
      @(negedge clk);
      u_memory.aw_stall = 1'b0;
      reg_wait(REG_CTRL, CTRL_SOFT_RESET, 0, 20_000, $sformatf(
          "%s: CTRL.SOFT_RESET cleared", what));
      check(gap_dp_start.size() != 0, $sformatf("%s: no datapath reset", what));
      if (gap_dp_start.size() == 0) continue;
      gap_log_print(x - 4, access, $sformatf("%s, cycles from A", what));
      check_eq(gap_aw[0].accepted, x, $sformatf(
               "testbench, %s: cycle of the address handshake", what));
      gap_check_halt(access + 3 - longint'(invert), gap_dp_start[0], RATE_12, what);
      reg_read(REG_NEXT_SEQ, data);
      check_eq(data[15:0], (r + 1) * PER_ROUND, $sformatf(
          "%s: NEXT_SEQ after the soft reset", what));

      // the calibrated start and beats at the edge of the halt
      if (access + 3 == x + start_lag)
        check(!gap_started_at(access + 3), $sformatf("%s: burst started in A + 3", what));
      else
        check(gap_started_at(x + start_lag), $sformatf(
              "%s: no burst started in A + %0d, %0d cycles after the handshake",
              what,
              x + start_lag - access,
              start_lag
              ));
      for (int k = 0; k < 3; k++) begin
        edge_beats[k] += gap_offered_at(access + 1 + k, kept);
        edge_kept[k] += kept;
      end
      if (r == ROUNDS - 1) begin
        bit held;
        held = 1'b0;
        foreach (gap_w[i]) begin
          if (gap_w[i].offered == access + 2 && gap_w[i].accepted == access + 2 + HOLD)
            held = 1'b1;
        end
        check(held, $sformatf(
              "testbench, %s: no beat first offered in A + 2 held for %0d cycles", what, HOLD));
      end
    end

    // beats were seen in A + 1, A + 2 and A + 3, and only the last had their strobes cleared
    $display(
        "beats first offered in A + 1: %0d, %0d with strobes; A + 2: %0d, %0d; A + 3: %0d, %0d",
        edge_beats[0], edge_kept[0], edge_beats[1], edge_kept[1], edge_beats[2], edge_kept[2]);
    check(edge_beats[0] != 0 && edge_beats[1] != 0 && edge_beats[2] != 0,
          "testbench: no beat first offered in A + 1, A + 2 or A + 3");
    check_eq(edge_kept[0], edge_beats[0], "beats first offered in A + 1 with their strobes");
    check_eq(edge_kept[1], edge_beats[1], "beats first offered in A + 2 with their strobes");
    check_eq(edge_kept[2], 0, "beats first offered in A + 3 with strobes");

    wait_records(ROUNDS * PER_ROUND, 100_000, "lost-to-reset record of the last round");
    wait_cycles(500);
    gap_check_rounds(frames, jobs, ROUNDS, PER_ROUND);
    reg_check(REG_CNT_RECORDS, 32'hFFFF_FFFF, ROUNDS * PER_ROUND, "CNT_RECORDS");
    reg_check(REG_STATUS, GAP_STATUS_HALTED, 0, "STATUS.HALTED");
    free_frames(frames);
  endtask

  // An error response (cycle b) against the calibrated start of a burst. The first two addresses
  // of a record are let through one at a time with the responses held, and the second handshake
  // (cycle X) starts the third burst and the second burst's data a fixed number of cycles later,
  // measured in the first round. The first burst's response is then returned as SLVERR three, two
  // and one cycle before that burst start, the last with WREADY low for six cycles from b + 2.
  task automatic test_gap_bresp_halt();
    localparam int unsigned ROUNDS = 4;
    localparam int unsigned PER_ROUND = 3;
    localparam int unsigned HOLD = 6;
    localparam int unsigned QUIET = 3_000;
    localparam int unsigned FIRST_BEATS = BURST_BEATS;
    top_frame               frames         [$];
    job_t                   jobs           [$];
    int                     start_lag;
    int                     beat_lag;
    int unsigned            edge_beats     [3];
    int unsigned            edge_kept      [3];
    int unsigned            held_burst;
    int unsigned            records_before;
    longint unsigned        x;
    longint unsigned        response;
    longint unsigned        start;
    logic            [31:0] data;
    u_watchdog.set_limit(1_000_000);

    for (int i = 0; i < ROUNDS * PER_ROUND; i++) frames.push_back(new_frame(seed * 100 + i, 0, 0));
    for (int r = 0; r < ROUNDS; r++) jobs.push_back(make_job(8'(8'h71 + r), 3, 1, 16, 40, 0));
    axi_random(100, 0, 0);
    u_slot_source.gap_percent = 0;
    setup_ring(16);
    push_job(jobs[0]);
    reg_write(REG_IRQ_STATUS, 32'h3FFF);
    reg_write(REG_CTRL, CTRL_ENABLE);
    gap_log_on = 1'b1;
    feed_on = 1'b1;
    start_lag = -1;
    beat_lag = -1;
    edge_beats = '{0, 0, 0};
    edge_kept = '{0, 0, 0};

    for (int r = 0; r < ROUNDS; r++) begin
      string       what;
      int unsigned kept;
      what = (r == 0) ? "calibration" :
          $sformatf("error response %0d cycles before the burst start", 4 - r);
      for (int i = 0; i < PER_ROUND; i++) feed_frame(frames[r*PER_ROUND+i].h);
      gap_hold_record(r * PER_ROUND + PER_ROUND - 1, what);

      // the first burst written with its response held, the second address held behind it
      @(negedge clk);
      u_memory.b_stall = 1'b1;
      gap_pass_address(cycle + 6);
      start = cycle;
      while (!(gap_w.size() >= FIRST_BEATS && gap_w[FIRST_BEATS-1].accepted != GAP_NEVER &&
               gap_aw.size() == 2) && cycle - start < 2_000) begin
        @(negedge clk);
      end
      wait_cycles(10);
      @(negedge clk);
      check(
          gap_aw.size() == 2 && awvalid && gap_w.size() == FIRST_BEATS && gap_b.size() == 0 &&
            u_memory.bursts[$].addr == gap_aw[0].addr,
          $sformatf("testbench, %s: first burst written and the second address held", what));
      held_burst = u_memory.bursts.size() - 1;
      if (r != 0) u_memory.bursts[held_burst].resp = 2'b10;
      x = cycle + 12;

      if (r == 0) begin
        gap_pass_address(x);
        wait_cycles(40);
        check(gap_aw.size() == 3 && gap_aw[1].accepted == x && gap_w.size() > FIRST_BEATS,
              $sformatf("testbench, %s: one burst started behind the second address", what));
        if (gap_aw.size() >= 3 && gap_w.size() > FIRST_BEATS) begin
          start_lag = int'(gap_aw[2].cycle - x);
          beat_lag  = int'(gap_w[FIRST_BEATS].offered - x);
        end
        $display(
            "%0d: %s: next burst %0d and its own first beat %0d cycles after the address handshake",
            cycle, what, start_lag, beat_lag);
        check(start_lag > 0 && beat_lag > 0, "testbench: calibration lags");
        @(negedge clk);
        u_memory.aw_stall = 1'b0;
        u_memory.b_stall  = 1'b0;
        continue;
      end

      // the error response 4 - r cycles before the calibrated burst start
      response = x + longint'(start_lag) - 4 + r;
      records_before = records_valid();
      fork
        gap_pass_address(x);
        gap_pass_response(response);
        if (r == ROUNDS - 1) gap_hold_data(response + 2, HOLD);
      join
      wait_cycles(30);
      @(negedge clk);
      u_memory.aw_stall = 1'b0;
      u_memory.b_stall  = 1'b0;
      wait_cycles(QUIET);
      gap_log_print(x - 4, response, $sformatf("%s, cycles from b", what));
      check(gap_b.size() != 0 && gap_b[0].cycle == response && gap_b[0].resp == 2'b10, $sformatf(
            "testbench, %s: SLVERR not taken in the planned cycle", what));
      check_eq(gap_aw[1].accepted, x, $sformatf(
               "testbench, %s: cycle of the address handshake", what));
      gap_check_halt(response + 3 - longint'(invert), cycle, RATE_12, what);
      check_eq(records_valid(), records_before, $sformatf(
          "%s: records written while halted", what));
      reg_check(GAP_REG_CNT_AXI_ERR, 32'hFFFF_FFFF, r, $sformatf("%s: CNT_AXI_ERR", what));
      reg_check(REG_STATUS, GAP_STATUS_HALTED, GAP_STATUS_HALTED, $sformatf(
                "%s: STATUS.HALTED", what));
      reg_check(REG_IRQ_STATUS, 32'(1 << GAP_IRQ_AXI_ERR), 32'(1 << GAP_IRQ_AXI_ERR), $sformatf(
                "%s: IRQ_STATUS.AXI_ERR", what));
      reg_write(REG_IRQ_STATUS, 32'(1 << GAP_IRQ_AXI_ERR));

      if (response + 3 == x + start_lag)
        check(!gap_started_at(response + 3), $sformatf("%s: burst started in b + 3", what));
      else
        check(gap_started_at(x + start_lag), $sformatf(
              "%s: no burst started in b + %0d, %0d cycles after the handshake",
              what,
              x + start_lag - response,
              start_lag
              ));
      for (int k = 0; k < 3; k++) begin
        edge_beats[k] += gap_offered_at(response + 1 + k, kept);
        edge_kept[k] += kept;
      end
      if (r == ROUNDS - 1) begin
        bit held;
        held = 1'b0;
        foreach (gap_w[i]) begin
          if (gap_w[i].offered == response + 2 && gap_w[i].accepted == response + 2 + HOLD)
            held = 1'b1;
        end
        check(held, $sformatf(
              "testbench, %s: no beat first offered in b + 2 held for %0d cycles", what, HOLD));
      end

      // the soft reset clears the halt, and the next job takes the next round
      push_job(jobs[r]);
      reg_write(REG_CTRL, CTRL_ENABLE | CTRL_SOFT_RESET);
      reg_wait(REG_CTRL, CTRL_SOFT_RESET, 0, 20_000, $sformatf(
          "%s: CTRL.SOFT_RESET cleared", what));
      reg_check(REG_STATUS, GAP_STATUS_HALTED, 0, $sformatf(
                "%s: STATUS.HALTED after the soft reset", what));
      reg_read(REG_NEXT_SEQ, data);
      check_eq(data[15:0], (r + 1) * PER_ROUND, $sformatf(
          "%s: NEXT_SEQ after the soft reset", what));
    end

    $display(
        "beats first offered in b + 1: %0d, %0d with strobes; b + 2: %0d, %0d; b + 3: %0d, %0d",
        edge_beats[0], edge_kept[0], edge_beats[1], edge_kept[1], edge_beats[2], edge_kept[2]);
    check(edge_beats[0] != 0 && edge_beats[1] != 0 && edge_beats[2] != 0,
          "testbench: no beat first offered in b + 1, b + 2 or b + 3");

    wait_records(ROUNDS * PER_ROUND, 100_000, "lost-to-reset record of the last round");
    wait_cycles(500);
    gap_check_rounds(frames, jobs, ROUNDS, PER_ROUND);
    reg_check(REG_CNT_RECORDS, 32'hFFFF_FFFF, ROUNDS * PER_ROUND, "CNT_RECORDS");
    reg_check(GAP_REG_CNT_AXI_ERR, 32'hFFFF_FFFF, ROUNDS - 1, "CNT_AXI_ERR at the end");
    reg_check(GAP_REG_CNT_BRESP_TIMEOUT, 32'hFFFF_FFFF, 0, "CNT_BRESP_TIMEOUT");
    free_frames(frames);
  endtask

  // Holds the response of the next status write and returns it a number of cycles after the
  // write's last beat, with RING_WR_IDX and CNT_RECORDS read back to back around it.
  task automatic gap_status_response(input int unsigned delay, output longint unsigned last_beat,
                                     output longint unsigned response, input string what);
    int unsigned     from;
    int unsigned     status;
    longint unsigned offset;
    longint unsigned start;
    from = 0;
    for (int i = u_memory.bursts.size() - 1; i >= 0; i--) begin
      if (u_memory.bursts[i].addr[10:0] == 11'(STATUS_OFFSET)) begin
        from = i + 1;
        break;
      end
    end

    // the status burst follows the record's last frame burst
    status = 0;
    start  = cycle;
    while (status == 0 && cycle - start < 300_000) begin
      @(negedge clk);
      for (int i = from; i < u_memory.bursts.size(); i++) begin
        if (u_memory.bursts[i].addr[10:0] == GAP_LAST_FRAME_BURST) status = i + 1;
      end
    end
    u_memory.drop_response(status);
    while (!(u_memory.bursts.size() > status &&
             u_memory.bursts[status].last_w_cycle != u_memory.NEVER) &&
           cycle - start < 300_000) begin
      @(negedge clk);
    end
    check(
        status != 0 && u_memory.bursts.size() > status &&
          u_memory.bursts[status].addr[10:0] == 11'(STATUS_OFFSET),
        $sformatf("testbench, %s: status burst behind the last frame burst not written", what));
    offset = cycle - u_memory.cycle;
    last_beat = u_memory.bursts[status].last_w_cycle + offset;

    while (cycle + 12 < last_beat + delay) @(negedge clk);
    gap_poll_start(REG_RING_WR_IDX, REG_CNT_RECORDS);
    while (cycle + 2 < last_beat + delay) @(negedge clk);
    u_memory.release_dropped();
    while (u_memory.bursts[status].b_cycle == u_memory.NEVER && cycle - start < 300_000)
      @(negedge clk);
    response = u_memory.bursts[status].b_cycle + offset;
    wait_cycles(48);
    gap_poll_stop();
    check_eq(response, last_beat + delay, $sformatf("testbench, %s: response cycle", what));
    $display("%0d: %s: last beat in cycle %0d, response in cycle %0d", cycle, what, last_beat,
             response);
  endtask

  // The reads around a status response (cycle b) against its commit: RING_WR_IDX moves from
  // b + 3 and CNT_RECORDS from b + 4 on, or neither moves.
  function automatic void gap_check_commit(input longint unsigned response, input bit commits,
                                           input int unsigned earlier, input string what);
    int unsigned reads;
    reads = 0;
    foreach (apb_log[i]) begin
      longint unsigned setup;
      longint unsigned from;
      if (apb_log[i].write) continue;
      setup = apb_log[i].cycle - 1;
      if (apb_log[i].addr == REG_RING_WR_IDX) from = response + 3;
      else if (apb_log[i].addr == REG_CNT_RECORDS) from = response + 4;
      else continue;
      check_eq(apb_log[i].data, (commits && setup >= from) ? earlier + 1 : earlier, $sformatf(
               "%s: read of 0x%03h with its setup phase %0d cycles from the response",
               what,
               apb_log[i].addr,
               longint'(setup) - longint'(response)
               ));
      reads++;
    end
    check(reads >= 20, $sformatf("testbench, %s: %0d reads around the response", what, reads));
  endfunction

  // a late response leaves the record uncommitted, with the DMA halted by the timeout
  task automatic gap_check_uncommitted(input int unsigned records, input string what);
    wait_cycles(3_000);
    reg_check(REG_RING_WR_IDX, 32'hFFFF_FFFF, records, $sformatf("%s: RING_WR_IDX", what));
    reg_check(REG_CNT_RECORDS, 32'hFFFF_FFFF, records, $sformatf("%s: CNT_RECORDS", what));
    reg_check(REG_OLDEST_SEQ, 32'hFFFF_FFFF, records, $sformatf("%s: OLDEST_SEQ", what));
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_RECORD) | 32'(1 << GAP_IRQ_TIMEOUT),
              32'(1 << GAP_IRQ_TIMEOUT), $sformatf("%s: IRQ_STATUS.RECORD and TIMEOUT", what));
    reg_check(GAP_REG_CNT_BRESP_TIMEOUT, 32'hFFFF_FFFF, 1, $sformatf(
          "%s: CNT_BRESP_TIMEOUT", what));
    reg_check(REG_STATUS, GAP_STATUS_HALTED, GAP_STATUS_HALTED, $sformatf(
          "%s: STATUS.HALTED", what));
    reg_check(GAP_REG_CNT_AXI_ERR, 32'hFFFF_FFFF, 0, $sformatf("%s: CNT_AXI_ERR", what));
  endtask

  task automatic gap_late_start(input job_t job, ref top_frame frames[$], input int first,
                                input int count, input int unsigned limit);
    setup_ring(16);
    reg_write(GAP_REG_BRESP_TIMEOUT, limit);
    push_job(job);
    reg_write(REG_IRQ_STATUS, 32'h3FFF);
    reg_write(REG_CTRL, CTRL_ENABLE);
    for (int i = first; i < first + count; i++) feed_frame(frames[i].h);
    feed_on = 1'b1;
  endtask

  task automatic gap_hard_reset();
    @(negedge clk);
    rst_n = 1'b0;
    hard_epoch++;
    first_burst = u_memory.bursts.size();
    feed_on = 1'b0;
    feed_q.delete();
    feed_beat = -1;
    u_slot_source.clear();
    wait_cycles(10);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
  endtask

  // A status write's response with BRESP_TIMEOUT at LIMIT, c the cycle of the write's last beat:
  // in cycle c + LIMIT the record commits, and in the cycle of the timeout (c + LIMIT + 1), or FAR
  // cycles later, it commits nothing. A hard reset clears the halt after each late response.
  task automatic test_gap_late_okay();
    localparam int unsigned LIMIT = 400;
    localparam int unsigned FAR = 300;
    localparam int unsigned FRAMES = 7;
    top_frame        frames    [$];
    top_record       list      [$];
    job_t            job;
    longint unsigned last_beat;
    longint unsigned response;
    u_watchdog.set_limit(600_000);

    job = make_job(8'h81, 3, 1, 16, 40, 0);
    for (int i = 0; i < FRAMES; i++) frames.push_back(new_frame(seed * 100 + i, 0, 0));
    axi_random(100, 0, 0);
    u_slot_source.gap_percent = 0;

    // the last cycle in time, then the first one late
    gap_late_start(job, frames, 0, 3, LIMIT);
    wait_records(1, 100_000, "first record");
    wait_cycles(20);
    reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_RECORD));
    gap_status_response(LIMIT, last_beat, response, "response in c + BRESP_TIMEOUT");
    gap_check_commit(response, 1'b1, 1, "response in c + BRESP_TIMEOUT");
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_RECORD) | 32'(1 << GAP_IRQ_TIMEOUT),
              32'(1 << IRQ_RECORD), "response in time: IRQ_STATUS.RECORD and TIMEOUT");
    reg_check(REG_OLDEST_SEQ, 32'hFFFF_FFFF, 2, "response in time: OLDEST_SEQ");
    reg_check(GAP_REG_CNT_BRESP_TIMEOUT, 32'hFFFF_FFFF, 0, "response in time: CNT_BRESP_TIMEOUT");
    reg_check(REG_STATUS, GAP_STATUS_HALTED, 0, "response in time: STATUS.HALTED");
    reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_RECORD));
    gap_status_response(LIMIT + 1, last_beat, response, "response in c + BRESP_TIMEOUT + 1");
    gap_check_commit(response, invert, 2, "response in c + BRESP_TIMEOUT + 1");
    gap_check_uncommitted(2, "response in c + BRESP_TIMEOUT + 1");

    // a response long after the timeout
    gap_hard_reset();
    gap_late_start(job, frames, 3, 2, LIMIT);
    wait_records(1, 100_000, "first record after the hard reset");
    wait_cycles(20);
    reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_RECORD));
    gap_status_response(LIMIT + FAR, last_beat, response, "response in c + BRESP_TIMEOUT + FAR");
    gap_check_commit(response, 1'b0, 1, "response in c + BRESP_TIMEOUT + FAR");
    gap_check_uncommitted(1, "response in c + BRESP_TIMEOUT + FAR");

    // the hard reset clears the halt
    gap_hard_reset();
    gap_late_start(job, frames, 5, 2, LIMIT);
    wait_records(2, 100_000, "records after the second hard reset");
    wait_cycles(100);
    reg_check(REG_RING_WR_IDX, 32'hFFFF_FFFF, 2, "after the second hard reset: RING_WR_IDX");
    reg_check(REG_STATUS, GAP_STATUS_HALTED, 0, "after the second hard reset: STATUS.HALTED");

    // every status write carried its record's bytes, the late ones included
    for (int e = 0; e < 3; e++) begin
      int first;
      int count;
      first = (e == 0) ? 0 : 2 * e + 1;
      count = (e == 0) ? 3 : 2;
      check_sequence(e, 0, count, list);
      foreach (list[i]) begin
        check_decoded(list[i], frames[first+i], job, i, $sformatf("epoch %0d seq %0d", e, i));
      end
    end
    free_frames(frames);
  endtask

  // a copy of the marker over a frame's beats from first on, the rest of those beats silent
  function automatic void gap_marker_copy(input int h, input int first);
    int period;
    int marker;
    period = apz_m_frame_beats(h);
    marker = apz_m_marker_beats(h);
    check(first >= marker && first + marker <= period, $sformatf(
          "testbench: copy at frame beat %0d outside the codeword", first));
    for (int b = 0; b < marker; b++) begin
      for (int lane = 0; lane < LANES; lane++)
        apz_m_set_rx(h, first + b, lane, apz_m_tx_count(h, b, lane, PULSE), 0);
    end
  endfunction

  // the last marker beats of a frame replaced by its marker
  function automatic void gap_marker_at_end(input int h);
    gap_marker_copy(h, apz_m_frame_beats(h) - apz_m_marker_beats(h));
  endfunction

  // marker correlation of frames sent back to back, for a marker starting at a beat
  function automatic int gap_hits(ref top_frame frames[$], input int first);
    int hits;
    int period;
    period = frames[0].shape.frame_beats;
    hits   = 0;
    for (int j = 0; j < MARKER_SYMS; j++) begin
      int slot;
      int beat;
      int h;
      slot = apz_m_marker_slot(frames[0].shape.m_log2, j);
      beat = first + j * frames[0].shape.symbol_beats + slot / LANES;
      if (beat / period >= frames.size()) continue;
      h = frames[beat/period].h;
      if (apz_m_rx_count(h, beat % period, slot % LANES) != 0 &&
          apz_m_rx_erased(h, beat % period, slot % LANES) == 0)
        hits++;
    end
    return hits;
  endfunction

  task automatic gap_wait_beats(input longint unsigned beats, output longint unsigned at,
                                input string what);
    longint unsigned start;
    start = cycle;
    while (slot_beats < beats && cycle - start < 200_000) @(posedge clk);
    check(slot_beats >= beats, $sformatf("%s: slot beat %0d not taken", what, beats));
    at = cycle;
  endtask

  function automatic logic [31:0] gap_marker_beat(input int beat);
    return GAP_MARKER_VALID | 32'(16'(u_slot_source.first_beat_num + 16'(beat)));
  endfunction

  // Marker hits completed by the last beat of a codeword at the old position, at M = 16. Frame 2
  // carries marker pulses over its codeword's last marker beats, which LOCK keeps and then drops
  // at the next marker.
  // The marker of frame 4 is erased, so sync is in FLYWHEEL while frame 4's codeword fills, and
  // the same pulses over its last beats must end it with SYNC_LOST and enter VERIFY there. The
  // marker of frame 5 is erased too, so the check one frame period later misses and sync searches
  // again, and frames 6 and 7 lock. STATUS.SYNC and MARKER_BEAT are read back to back throughout.
  task automatic test_gap_hit_last_beat();
    localparam int FRAMES = 8;
    top_frame               frames         [           $];
    top_record              list           [           $];
    job_t                   job;
    int                     period;
    int                     marker;
    int                     starts         [           $];
    int                     states         [           $];
    logic            [ 7:0] status         [STATUS_BYTES];
    longint unsigned        window_start;
    longint unsigned        window_end;
    longint unsigned        at;
    longint unsigned        flywheel_first;
    longint unsigned        flywheel_last;
    longint unsigned        verify_first;
    longint unsigned        search_first;
    int unsigned            reads;
    bit                     third_seen;
    logic            [31:0] second_marker;
    logic            [31:0] third_marker;
    logic            [31:0] copy_marker;
    string                  trace;
    u_watchdog.set_limit(300_000);

    job = make_job(8'h91, 3, 1, 16, 40, 0);
    for (int i = 0; i < FRAMES; i++) frames.push_back(new_frame(seed * 100 + i, 0, 0));
    period = frames[0].shape.frame_beats;
    marker = frames[0].shape.marker_beats;
    gap_marker_at_end(frames[2].h);
    erase_beats(frames[4].h, 0, marker - 1);
    gap_marker_at_end(frames[4].h);
    erase_beats(frames[5].h, 0, marker - 1);

    // the input: acquisition hits at the markers and the two copies only, and misses where sync
    // checks frame 4's and frame 5's markers and where VERIFY checks after the copy in frame 4
    starts = '{
        0,
        period,
        2 * period,
        3 * period - marker,
        3 * period,
        5 * period - marker,
        6 * period,
        7 * period
    };
    for (int s = 0; s + marker <= FRAMES * period; s++) begin
      bit placed;
      placed = 1'b0;
      foreach (starts[i]) if (starts[i] == s) placed = 1'b1;
      if (placed)
        check(gap_hits(frames, s) >= acq_threshold(MODE_M16), $sformatf(
              "input: marker at beat %0d below the acquisition threshold", s));
      else if (gap_hits(frames, s) >= acq_threshold(MODE_M16))
        fail($sformatf("input: acquisition hit for a marker at beat %0d", s));
    end
    check(gap_hits(frames, 4 * period) < lock_threshold(MODE_M16), "input: frame 4's marker hits");
    check(gap_hits(frames, 5 * period) < lock_threshold(MODE_M16), "input: frame 5's marker hits");
    check(gap_hits(frames, 6 * period - marker) < lock_threshold(MODE_M16),
          "input: a hit one frame period after the copy in frame 4");

    axi_random(100, 0, 0);
    u_slot_source.gap_percent = 0;
    setup_ring(16);
    set_sync(MODE_M16);
    push_job(job);
    reg_write(REG_IRQ_STATUS, 32'h3FFF);
    reg_write(REG_CTRL, CTRL_ENABLE);
    gap_poll_start(REG_STATUS, GAP_REG_MARKER_BEAT);
    foreach (frames[i]) feed_frame(frames[i].h);
    feed_on = 1'b1;

    // around the copy in frame 2, up to after frame 3's marker
    gap_wait_beats(3 * period - 2 * marker, window_start, "frame 2");
    gap_wait_beats(3 * period + 2 * marker, window_end, "frame 3");
    wait_cycles(64);
    window_end = cycle;
    gap_wait_beats(4 * period, at, "frame 4");
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 0, "hit kept and dropped in LOCK: CNT_LOCK_LOSS");
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 1, "hit kept and dropped in LOCK: CNT_LOCK");
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_LOSS), 0,
              "hit kept and dropped in LOCK: IRQ_STATUS.LOSS");
    gap_wait_beats(FRAMES * period, at, "frame 7");
    wait_records(FRAMES - 1, 100_000, "records");
    wait_cycles(200);
    gap_poll_stop();

    // STATUS.SYNC reads in order
    foreach (apb_log[i]) begin
      if (apb_log[i].write || apb_log[i].addr != REG_STATUS) continue;
      if (states.size() == 0 || states[$] != int'(apb_log[i].data[1:0]))
        states.push_back(int'(apb_log[i].data[1:0]));
    end
    trace = "";
    foreach (states[i]) trace = {trace, $sformatf("%0d", states[i])};
    $display("STATUS.SYNC went %s (0 SEARCH, 1 VERIFY, 2 LOCK, 3 FLYWHEEL)", trace);
    check(trace == "01231012", $sformatf("STATUS.SYNC went %s, expected 01231012", trace));

    // in LOCK the copy in frame 2 is not acted on
    second_marker = gap_marker_beat(2 * period);
    third_marker = gap_marker_beat(3 * period);
    copy_marker = gap_marker_beat(5 * period - marker);
    third_seen = 1'b0;
    reads = 0;
    foreach (apb_log[i]) begin
      longint unsigned setup;
      setup = apb_log[i].cycle - 1;
      if (apb_log[i].write || setup < window_start || setup > window_end) continue;
      if (apb_log[i].addr == REG_STATUS) begin
        check_eq(apb_log[i].data[1:0], GAP_LOCK, $sformatf(
                 "STATUS.SYNC %0d cycles into the window around the copy in frame 2",
                 longint'(setup) - longint'(window_start)));
      end else if (apb_log[i].addr == GAP_REG_MARKER_BEAT) begin
        reads++;
        if (apb_log[i].data == third_marker) third_seen = 1'b1;
        else
          check(!third_seen && apb_log[i].data == second_marker, $sformatf(
                "MARKER_BEAT 0x%05h around the copy in frame 2, expected 0x%05h, then 0x%05h",
                apb_log[i].data, second_marker, third_marker));
      end
    end
    check(third_seen && reads >= 20, "testbench: MARKER_BEAT not read up to frame 3's marker");

    // in FLYWHEEL the copy in frame 4 enters VERIFY at its own start
    flywheel_first = 0;
    flywheel_last  = 0;
    verify_first   = 0;
    search_first   = 0;
    foreach (apb_log[i]) begin
      if (apb_log[i].write || apb_log[i].addr != REG_STATUS) continue;
      if (apb_log[i].data[1:0] == GAP_FLYWHEEL) begin
        if (flywheel_first == 0) flywheel_first = apb_log[i].cycle - 1;
        flywheel_last = apb_log[i].cycle - 1;
      end else if (flywheel_last != 0 && verify_first == 0 && apb_log[i].data[1:0] == GAP_VERIFY)
        verify_first = apb_log[i].cycle - 1;
      else if (verify_first != 0 && search_first == 0 && apb_log[i].data[1:0] == GAP_SEARCH)
        search_first = apb_log[i].cycle - 1;
    end
    reads = 0;
    foreach (apb_log[i]) begin
      longint unsigned setup;
      setup = apb_log[i].cycle - 1;
      if (apb_log[i].write || apb_log[i].addr != GAP_REG_MARKER_BEAT || verify_first == 0) continue;
      if (setup >= verify_first && setup < search_first) begin
        reads++;
        check(apb_log[i].data == copy_marker, $sformatf(
              "MARKER_BEAT 0x%05h in VERIFY after the copy in frame 4, expected its start 0x%05h",
              apb_log[i].data, copy_marker));
      end else if (setup >= flywheel_first && setup <= flywheel_last) begin
        check(apb_log[i].data == third_marker, $sformatf(
              "MARKER_BEAT 0x%05h in FLYWHEEL, expected frame 3's marker 0x%05h", apb_log[i].data,
              third_marker));
      end
    end
    check(reads != 0, "no MARKER_BEAT read in VERIFY after the copy in frame 4");
    reg_check(GAP_REG_MARKER_BEAT, 32'hFFFF_FFFF, gap_marker_beat(7 * period),
              "MARKER_BEAT at the end");

    // records: frame 2 decoded as it was received, frame 4's codeword ended without a decode
    check_sequence(0, 0, FRAMES - 1, list);
    foreach (list[i]) begin
      int f;
      f = (i < 4 || (i == 4 && invert)) ? i : i + 1;
      if (i == 4 && !invert) begin
        expected_status(job, 4, 0, 1'b0, 0, 32'(1 << GAP_FLAG_SYNC_LOST), 1'b0, status);
        compare_status(list[i], status, "seq 4, frame 4's codeword ended by the hit in FLYWHEEL");
      end else begin
        check_decoded(list[i], frames[f], job, i, $sformatf("seq %0d (frame %0d)", i, f));
        if (f != 2) check(list[i].flag(F_GOOD), $sformatf("seq %0d: clean codeword not good", i));
      end
    end
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 2, "CNT_LOCK");
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_LOSS), 32'(1 << IRQ_LOSS), "IRQ_STATUS.LOSS");
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 1,
              "CNT_LOCK_LOSS after the re-acquisition in FLYWHEEL and the VERIFY that missed");
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, "CNT_DROP_CW");
    reg_check(REG_CNT_RECORDS, 32'hFFFF_FFFF, FRAMES - 1, "CNT_RECORDS");
    reg_check(REG_STATUS, 32'h3, GAP_LOCK, "STATUS.SYNC at the end");
    free_frames(frames);
  endtask
