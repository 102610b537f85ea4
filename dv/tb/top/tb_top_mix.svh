  // registers and bits not named elsewhere
  localparam logic [11:0] REG_JOB_ACCEPTED = 12'h034;
  localparam logic [31:0] IRQ_DEFINED = 32'h1FFF;
  localparam int unsigned STATUS_HALTED = 5;
  localparam int unsigned STATUS_SOFT_BUSY = 6;
  localparam int unsigned SYNC_VERIFY = 1;
  localparam int unsigned MIX_COMBINATIONS = 8;
  localparam int unsigned STATUS_BUSY = 4;
  localparam int unsigned STATUS_ACTIVE = 7;
  localparam logic [3:0] AWCACHE_VALUE = 4'b0011;
  // events the mix never causes, and those every run must show
  localparam logic [31:0] IRQ_NEVER_IN_MIX = 32'h17F4;
  localparam logic [31:0] IRQ_ALWAYS_IN_MIX = 32'h080B;

  // origin is the index of the job in the seed's sequence, kept by its copies
  typedef struct {
    job_t job;
    int   pulse;
    int   origin;
  } mix_job_t;

  mix_job_t        mix_plan[$];
  top_frame        mix_sent[$];
  int              mix_sent_job[$];
  int unsigned     mix_marks[$];
  longint unsigned mix_release[$];
  int unsigned     mix_lost_upto[$];
  int unsigned     mix_pushed = 0;
  int unsigned     mix_fed = 0;
  int unsigned     mix_mode_starts = 0;
  int              mix_last_fed_mode = -1;
  int              mix_sync_mode = -1;
  int              mix_rerun_from = 0;
  bit              mix_left_undecoded[$];
  bit              mix_among_rerun[$];
  bit              mix_loopback = 1'b1;
  bit              mix_feed_on = 1'b0;
  bit              mix_feeder_busy = 1'b0;
  bit              mix_push_on = 1'b0;
  bit              mix_sw_on = 1'b0;
  bit              mix_sw_busy = 1'b0;
  bit              mix_chaos_on = 1'b0;
  bit              mix_provisional = 1'b0;
  bit              mix_resetting = 1'b0;
  bit              mix_watch = 1'b0;
  int unsigned     mix_chaos_scale = 1;
  logic     [31:0] mix_irq_enable = '0;
  logic     [31:0] mix_irq_seen = '0;
  int unsigned     mix_irq_reads = 0;
  int unsigned     mix_irq_high = 0;
  int unsigned     mix_status_reads = 0;
  int unsigned     mix_ring_rd = 0;
  int unsigned     mix_consumed = 0;
  int unsigned     mix_ring_reads = 0;
  logic     [31:0] mix_job_status = '0;
  logic     [31:0] mix_rng = 32'h1;
  logic     [31:0] mix_chaos_rng = 32'h1;

  // what the port and register monitors below keep for the checks at the end
  logic     [31:0] mix_irq_all = '0;
  int unsigned     mix_job_end_sets = 0;
  bit              mix_job_end_clear = 1'b1;
  int              mix_end_kind[int];
  int unsigned     mix_whole_sent[$];
  int unsigned     mix_sandwiches = 0;
  int unsigned     mix_idle_status = 0;
  bit              mix_busy_read = 1'b0;
  bit              mix_frame_reported[$];
  longint unsigned mix_cycle = 0;
  longint unsigned mix_soft_write = 0;
  bit              mix_drain_on = 1'b0;
  int unsigned     mix_dp_low = 0;
  longint unsigned mix_dp_start_at[$];
  longint unsigned mix_dp_release_at[$];
  int unsigned     mix_drain_cleared = 0;
  logic            mix_aw_wait_prev = 1'b0;
  logic            mix_w_wait_prev = 1'b0;
  bit              mix_w_in_burst = 1'b0;
  longint unsigned mix_aw_raise[$];
  logic     [39:0] mix_aw_raise_addr[$];
  longint unsigned mix_w_first[$];
  longint unsigned mix_aw_taken[$];
  logic     [39:0] mix_aw_taken_addr[$];
  logic     [ 7:0] mix_aw_taken_len[$];
  longint unsigned mix_rd_write_at[$];
  int unsigned     mix_rd_write_value[$];

  // o_irq against every IRQ_STATUS read: the read returns the setup-phase value, and o_irq in
  // the access phase follows IRQ_STATUS & IRQ_ENABLE of the setup phase
  always @(posedge clk) begin
    if (mix_watch && rst_n && psel && penable && pready) begin
      if (pwrite && paddr == REG_IRQ_ENABLE) begin
        mix_irq_enable = pwdata & IRQ_DEFINED;
      end else if (!pwrite && paddr == REG_IRQ_STATUS) begin
        mix_irq_reads++;
        if (irq) mix_irq_high++;
        mix_irq_all |= prdata;
        if (prdata[IRQ_JOB_END] && mix_job_end_clear) begin
          mix_job_end_sets++;
          mix_job_end_clear = 1'b0;
        end
        check((prdata & ~IRQ_DEFINED) == 0, $sformatf("IRQ_STATUS reserved bits 0x%08h", prdata));
        check(irq == ((prdata & mix_irq_enable) != 0), $sformatf(
              "%0d: o_irq %0b with IRQ_STATUS 0x%04h and IRQ_ENABLE 0x%04h", cycle, irq, prdata,
              mix_irq_enable));
      end else if (!pwrite && paddr == REG_STATUS) begin
        mix_status_reads++;
        check((prdata & 32'hFFFF_FF0C) == 0, $sformatf("STATUS reserved bits 0x%08h", prdata));
        check(!prdata[STATUS_HALTED], "STATUS.HALTED without an error response");
        if (!mix_resetting)
          check(!prdata[STATUS_SOFT_BUSY], $sformatf("%0d: STATUS.SOFT_BUSY outside a soft reset",
                                                     cycle));
      end else if (pwrite && paddr == REG_IRQ_STATUS && pwdata[IRQ_JOB_END]) begin
        mix_job_end_clear = 1'b1;
      end else if (!pwrite && paddr == REG_JOB_STATUS && prdata[26]) begin
        int expected;
        expected = mix_end_kind.exists(int'(prdata[23:16])) ? mix_end_kind[int'(prdata[23:16])] :
            int'(END_BY_COUNT);
        // -1 marks a job that may have ended by its count or at the soft reset
        check(int'(prdata[25:24]) == expected ||
              (expected < 0 && (prdata[25:24] == 2'(END_BY_COUNT) ||
                                prdata[25:24] == 2'(END_SOFT_RESET))), $sformatf(
              "%0d: JOB_STATUS 0x%08h: job 0x%02h ended with LAST_END %0d, expected %0d", cycle,
              prdata, prdata[23:16], prdata[25:24], expected));
      end
    end
  end

  // port rules through the run, with a cycle count of its own that matches the record cycles:
  // constant address fields, the soft-reset drain and the datapath reset, and the bursts and
  // ring index writes for the full-ring check at the end
  always @(posedge clk) begin
    mix_cycle++;
    if (mix_watch && rst_n) begin
      if (awvalid)
        check(awid == 4'd0 && awcache == AWCACHE_VALUE && awprot == 3'd0, $sformatf(
              "%0d: AWID %0d, AWCACHE 0x%01h, AWPROT %0d", mix_cycle, awid, awcache, awprot));

      if (psel && penable && pready && pwrite && paddr == REG_RING_RD_IDX) begin
        mix_rd_write_at.push_back(mix_cycle);
        mix_rd_write_value.push_back(int'(pwdata[15:0]));
      end
      if (psel && penable && pready && pwrite && paddr == REG_CTRL && pwdata[2] && slot_tready &&
          !mix_drain_on) begin
        mix_drain_on = 1'b1;
        mix_soft_write = mix_cycle;
      end

      // drain: no new burst, and every beat first offered goes out without strobes
      if (mix_drain_on && slot_tready && mix_cycle >= mix_soft_write + DRAIN_START) begin
        check(!awvalid || mix_aw_wait_prev, $sformatf(
              "%0d: a new burst at 0x%0h started during the soft-reset drain", mix_cycle, awaddr));
        if (wvalid && !mix_w_wait_prev) begin
          check_eq(wstrb, 0, $sformatf(
                   "%0d: a write beat first offered during the soft-reset drain with strobes set",
                   mix_cycle));
          mix_drain_cleared++;
        end
      end

      // datapath reset, seen at o_slot_tready
      if (!slot_tready) begin
        if (mix_dp_low == 0) mix_dp_start_at.push_back(mix_cycle);
        mix_dp_low++;
        check(!awvalid && !wvalid && !data_tready, $sformatf(
              "%0d: AWVALID %0b, WVALID %0b or o_data_tready %0b during the datapath reset",
              mix_cycle, awvalid, wvalid, data_tready));
      end else if (mix_dp_low != 0) begin
        check_eq(mix_dp_low, DP_RESET_CYCLES, "cycles of the datapath reset at o_slot_tready");
        mix_dp_release_at.push_back(mix_cycle);
        mix_dp_low = 0;
        mix_drain_on = 1'b0;
      end

      if (awvalid && !mix_aw_wait_prev) begin
        mix_aw_raise.push_back(mix_cycle);
        mix_aw_raise_addr.push_back(awaddr);
      end
      if (awvalid && awready) begin
        mix_aw_taken.push_back(mix_cycle);
        mix_aw_taken_addr.push_back(awaddr);
        mix_aw_taken_len.push_back(awlen);
      end
      if (wvalid && wready) begin
        if (!mix_w_in_burst) mix_w_first.push_back(mix_cycle);
        mix_w_in_burst = !wlast;
      end
      mix_aw_wait_prev = awvalid && !awready;
      mix_w_wait_prev = wvalid && !wready;
    end
  end

  // progress, so that a run that stops moving shows where
  always @(posedge clk) begin
    if (mix_watch && cycle % 25_000 == 0)
      $display("%0d: progress: %0d records, %0d frames sent, jobs fed %0d pushed %0d, JOB_STATUS 0x%08h, user beats queued %0d, slot items queued %0d, AWVALID %0b WVALID %0b BVALID %0b",
               cycle, records_valid(), mix_sent.size(), mix_fed, mix_pushed, mix_job_status,
               u_data_source.pending(), feed_q.size(), awvalid, wvalid, bvalid);
  end

  function automatic int mix_index_of(input logic [7:0] id);
    foreach (mix_plan[j]) if (mix_plan[j].job.id == id) return j;
    return -1;
  endfunction

  // a job of every order and rate: the orders in random order, each with its two rates one
  // after the other in random order. The first codeword after a sync restart is committed only at
  // the marker after it, so the first job of an order takes two codewords.
  function automatic void mix_make_plan();
    int modes[4];
    foreach (modes[m]) modes[m] = m;
    for (int m = 3; m > 0; m--) begin
      int k;
      int t;
      mix_rng = rng_next(mix_rng);
      k = int'(mix_rng % (m + 1));
      t = modes[m];
      modes[m] = modes[k];
      modes[k] = t;
    end
    foreach (modes[m]) begin
      int first_rate;
      mix_rng = rng_next(mix_rng);
      first_rate = int'(mix_rng % 2);
      for (int r = 0; r < 2; r++) begin
        mix_job_t entry;
        int mode;
        int rate;
        int limit;
        int early;
        int scale;
        int erase;
        int count;
        int j;
        j = mix_plan.size();
        mode = modes[m];
        rate = (r == 0) ? first_rate : 1 - first_rate;
        mix_rng = rng_next(mix_rng);
        limit = mix_loopback ? 1 + int'(mix_rng % 4) : 3 + int'(mix_rng % ((mode >= MODE_M64) ? 3 : 2));
        mix_rng = rng_next(mix_rng);
        early = (mix_rng % 4 != 0) ? 1 : 0;
        mix_rng = rng_next(mix_rng);
        if (r == 0) count = 2;
        else count = (mode >= MODE_M64) ? 1 : 1 + int'(mix_rng % 2);
        mix_rng = rng_next(mix_rng);
        if (mix_loopback) begin
          int scales[$] = '{8, 12, 16, 20, 24, 32, 48};
          scale = scales[mix_rng%scales.size()];
          mix_rng = rng_next(mix_rng);
          erase = 8 + int'(mix_rng % 60);
          mix_rng = rng_next(mix_rng);
          entry.pulse = 1 + int'(mix_rng % 4);
        end else begin
          scale = apz_m_nominal_scale(ks_working(rate), kb_of(mode));
          erase = apz_m_nominal_erase(ks_working(rate));
          entry.pulse = PULSE;
        end
        entry.job = make_job(8'(8'h20 + j), limit, early, scale, erase, count, mode, rate);
        entry.origin = j;
        mix_plan.push_back(entry);
        $display("job %0d (id 0x%02h): %s, limit %0d, early stop %0d, scale %0d, erase %0d, pulse %0d, %0d codewords",
                 j, entry.job.id, mode_name(mode, rate), limit, early, scale, erase, entry.pulse,
                 count);
      end
    end
  endfunction

  // a frame of a job: clean at the job's pulse count through the loopback, and on the slot
  // input clean, noisy but decodable, or failing at the limit
  function automatic top_frame mix_new_frame(input int j, input int frame_seed);
    top_frame frame;
    job_t job;
    job = mix_plan[j].job;
    if (mix_loopback) begin
      int h;
      h = apz_m_new(job.mode + 4, job.rate, NZ_MAX, LLR_W, SM_W, N_OUTER, WIN_LEN);
      check(h >= 0, "model: no context for the build's parameters");
      apz_m_data_random(h, frame_seed);
      apz_m_encode(h);
      apz_m_channel_clean(h, mix_plan[j].pulse);
      frame = new(h, job.mode, job.rate, layout(job.mode, job.rate));
      frame.decode(job);
    end else begin
      int kind;
      mix_rng = rng_next(mix_rng);
      kind = int'(mix_rng % 4);
      if (kind == 0 || (kind == 1 && job.limit < 4)) begin
        frame = new_frame(frame_seed, 0, 0, job.mode, job.rate);
        frame.decode(job);
      end else begin
        frame = pick_frame(job, frame_seed, kind == 3, (kind == 3) ? "failing" : "noisy");
      end
    end
    return frame;
  endfunction

  // the input can take the next frame once the last one is wholly queued or taken
  task automatic mix_wait_room();
    if (mix_loopback) while (mix_feed_on && u_data_source.pending() != 0) @(posedge clk);
    else while (mix_feed_on && feed_q.size() != 0) @(posedge clk);
  endtask

  // each job's frames go out once it is pushed; ENC_CTRL is written after the last frame of the
  // job before has been taken, so it applies from the first frame of this one
  task automatic mix_feeder();
    forever begin
      int j;
      bit new_order;
      mix_feeder_busy = 1'b0;
      @(posedge clk);
      if (!mix_feed_on || mix_fed >= mix_pushed) continue;
      mix_feeder_busy = 1'b1;
      j = int'(mix_fed);
      mix_wait_room();
      if (!mix_feed_on) continue;
      new_order = mix_plan[j].job.mode != mix_last_fed_mode;
      if (new_order) mix_mode_starts++;
      mix_last_fed_mode = mix_plan[j].job.mode;
      if (mix_loopback)
        set_encoder(int'(mix_plan[j].job.mode), int'(mix_plan[j].job.rate), 1'b1,
                    mix_plan[j].pulse);
      for (int i = 0; i < mix_plan[j].job.count; i++) begin
        top_frame frame;
        mix_wait_room();
        if (!mix_feed_on) break;
        // the valid gaps alone fall behind a slow job, and the register read is left out while
        // too few frames have been sent to fill the buffers
        if (!mix_loopback) begin
          int held;
          held = mix_provisional ? 1 : 2;
          if (mix_sent.size() > records_valid() + held)
            feed_pace(held, 0, mix_feed_on, $sformatf("mix frame %0d", mix_sent.size()));
          if (!mix_feed_on) break;
        end
        frame = mix_new_frame(j, seed * 1000 + mix_sent.size() * 3 + 1);
        $display("%0d: frame %0d of job %0d sent: model iterations %0d, crc %0b, overflowed symbols %0d",
                 cycle, mix_sent.size(), j, frame.iters, frame.crc, frame.ovf);
        mix_sent.push_back(frame);
        mix_sent_job.push_back(j);
        if (mix_loopback) begin
          send_user_frame(frame);
        end else begin
          // valid gaps so that the decoder keeps pace: an inner pass takes longer against the
          // frame period at the low orders
          u_slot_source.gap_percent = 45 - 10 * mix_plan[j].job.mode;
          feed_frame(frame.h);
        end
        mix_provisional = new_order && i == 0;
      end
      if (mix_feed_on) mix_fed = j + 1;
    end
  endtask

  // one pass of the software: acknowledge interrupts, load the sync thresholds of the head
  // job, keep the queue full, read the ring, now and then change the mask or read STATUS
  task automatic mix_service(input bit read_ring);
    logic [31:0] status;
    logic [31:0] data;
    reg_read(REG_IRQ_STATUS, status);
    mix_irq_seen |= status;
    if (status != 0) reg_write(REG_IRQ_STATUS, status);

    if (mix_push_on) begin
      reg_read(REG_JOB_STATUS, data);
      while (mix_push_on && data[1:0] < 2 && mix_pushed < mix_plan.size()) begin
        push_job(mix_plan[mix_pushed].job);
        mix_pushed++;
        data[1:0] = data[1:0] + 1;
      end
      reg_read(REG_JOB_STATUS, data);
      mix_job_status = data;
      if (data[1:0] != 0) begin
        int j;
        j = mix_index_of(data[15:8]);
        check(j >= 0, $sformatf("JOB_STATUS.HEAD_JOB 0x%02h not a job pushed", data[15:8]));
        if (j >= 0 && mix_plan[j].job.mode != mix_sync_mode) begin
          set_sync(mix_plan[j].job.mode);
          mix_sync_mode = mix_plan[j].job.mode;
        end
      end
    end

    mix_rng = rng_next(mix_rng);
    if (read_ring || status[IRQ_RECORD] || mix_rng % 3 == 0) begin
      reg_read(REG_RING_WR_IDX, data);
      mix_ring_reads++;
      check(data[31:16] == 0 && data[15:0] < ring_entries, $sformatf(
            "RING_WR_IDX 0x%08h outside the ring", data));
      if (data[15:0] != 16'(mix_ring_rd)) begin
        int unsigned fresh;
        fresh = (data[15:0] + ring_entries - mix_ring_rd) % ring_entries;
        check(records.size() >= mix_consumed + fresh, $sformatf(
              "RING_WR_IDX %0d: %0d entries to read, %0d status writes answered", data[15:0],
              mix_consumed + fresh, records.size()));
        reg_write(REG_RING_RD_IDX, data);
        mix_consumed += fresh;
        mix_ring_rd = data[15:0];
      end
    end

    mix_rng = rng_next(mix_rng);
    if (mix_rng % 6 == 0) begin
      mix_rng = rng_next(mix_rng);
      reg_write(REG_IRQ_ENABLE, mix_rng & IRQ_DEFINED);
    end
    mix_rng = rng_next(mix_rng);
    if (mix_rng % 4 == 0) mix_status_sandwich();
  endtask

  // STATUS between two reads of NEXT_SEQ and OLDEST_SEQ, and JOB_STATUS between two of STATUS.
  // Only this software pushes jobs, so equal JOB_ACTIVE bits on both sides hold throughout, and
  // equal sequence numbers on both sides mean that no codeword was accepted or unreported.
  task automatic mix_status_sandwich();
    logic [31:0] next_before;
    logic [31:0] oldest_before;
    logic [31:0] status;
    logic [31:0] queue;
    logic [31:0] status_after;
    logic [31:0] next_after;
    logic [31:0] oldest_after;
    reg_read(REG_NEXT_SEQ, next_before);
    reg_read(REG_OLDEST_SEQ, oldest_before);
    reg_read(REG_STATUS, status);
    reg_read(REG_JOB_STATUS, queue);
    reg_read(REG_STATUS, status_after);
    reg_read(REG_NEXT_SEQ, next_after);
    reg_read(REG_OLDEST_SEQ, oldest_after);
    mix_sandwiches++;
    if (status[STATUS_ACTIVE] == status_after[STATUS_ACTIVE])
      check(status[STATUS_ACTIVE] == (queue[1:0] != 0), $sformatf(
            "%0d: STATUS.JOB_ACTIVE %0b with JOB_STATUS.COUNT %0d", cycle, status[STATUS_ACTIVE],
            queue[1:0]));
    if (next_before == oldest_before && next_after == next_before &&
        oldest_after == next_before) begin
      mix_idle_status++;
      check(!status[STATUS_BUSY] && !status_after[STATUS_BUSY], $sformatf(
            "%0d: STATUS.BUSY with every accepted codeword reported (NEXT_SEQ %0d)", cycle,
            next_before));
    end
  endtask

  // woken by o_irq, or after a random interval when the interrupts of interest are masked
  task automatic mix_software();
    forever begin
      longint unsigned start;
      int unsigned     interval;
      mix_rng = rng_next(mix_rng);
      interval = 100 + mix_rng % (mix_loopback ? 1_500 : 600);
      start = cycle;
      @(posedge clk);
      while (!irq && cycle - start < interval) @(posedge clk);
      if (!mix_sw_on) continue;
      mix_sw_busy = 1'b1;
      mix_service(1'b0);
      mix_sw_busy = 1'b0;
    end
  endtask

  // write-channel stalls, response stalls and delays and address stalls at random times
  task automatic mix_chaos();
    forever begin
      logic [31:0] r;
      mix_chaos_rng = rng_next(mix_chaos_rng);
      wait_cycles(2_000 + mix_chaos_rng % 12_000);
      if (!mix_chaos_on) continue;
      mix_chaos_rng = rng_next(mix_chaos_rng);
      r = mix_chaos_rng;
      case (r % 4)
        0: u_memory.stall_w((1_000 + (r >> 8) % 7_000) / mix_chaos_scale);
        1: u_memory.stall_b((500 + (r >> 8) % 4_000) / mix_chaos_scale);
        2: u_memory.stall_aw((300 + (r >> 8) % 3_000) / mix_chaos_scale);
        default: axi_random(50 + (r >> 8) % 51, ((r >> 16) % 120) / mix_chaos_scale,
                            ((r >> 24) % 200) / mix_chaos_scale);
      endcase
    end
  endtask

  // a soft reset once the input is idle, after a random delay: the codewords in flight are lost
  // and the job waiting at the reset, if any, takes frames again from its first one. Every job
  // that has not had all its frames reported by then runs again at the end.
  task automatic mix_soft_reset();
    longint unsigned start;
    logic     [31:0] data;
    logic     [31:0] seen;
    logic     [31:0] queue_before;
    logic     [31:0] status;
    int unsigned     next_before;
    int unsigned     upto;
    int              j;
    int              head;
    int unsigned     releases;
    int              fed_before;
    mix_push_on = 1'b0;
    mix_feed_on = 1'b0;
    while (mix_sw_busy || mix_feeder_busy) @(posedge clk);
    fed_before = int'(mix_fed);
    if (mix_loopback) begin
      start = cycle;
      while (u_data_source.pending() != 0 && cycle - start < 400_000) @(posedge clk);
      check(u_data_source.pending() == 0, "soft reset: user frames not taken");
    end else begin
      feed_stop();
      mix_whole_sent.push_back(feed_items_done);
    end
    mix_rng = rng_next(mix_rng);
    wait_cycles(mix_rng % 6_000);

    // whether frames of the jobs that the reset before left undecoded have gone out since it
    if (mix_marks.size() != 0 && mix_left_undecoded[$])
      mix_among_rerun.push_back(mix_frames_since_reset(mix_rerun_from) != 0);
    else mix_among_rerun.push_back(1'b0);
    mix_marks.push_back(mix_sent.size());

    // the sequence number, then the interrupts acknowledged and the queue, just ahead of the write
    reg_read(REG_NEXT_SEQ, data);
    next_before = data[15:0];
    reg_read(REG_IRQ_STATUS, seen);
    if (seen != 0) reg_write(REG_IRQ_STATUS, seen);
    reg_read(REG_JOB_STATUS, queue_before);
    mix_irq_seen = 0;
    mix_resetting = 1'b1;

    // software keeps reading JOB_STATUS through a long drain, and the reset can end the head job,
    // or the job behind it when the head has just reached its count, before it completes
    head = (queue_before[1:0] != 0) ? mix_index_of(queue_before[15:8]) : -1;
    if (head >= 0) begin
      mix_end_kind[int'(queue_before[15:8])] = -1;
      if (head + 1 < mix_plan.size()) mix_end_kind[int'(mix_plan[head+1].job.id)] = -1;
    end
    $display("%0d: soft reset after %0d frames sent, %0d records, JOB_STATUS 0x%08h, AWVALID %0b WVALID %0b",
             cycle, mix_sent.size(), records_valid(), queue_before, awvalid, wvalid);
    reg_write(REG_CTRL, CTRL_ENABLE | (mix_loopback ? CTRL_LOOPBACK : 32'h0) | CTRL_SOFT_RESET);
    mix_busy_read = 1'b0;
    releases = mix_dp_release_at.size();
    fork
      begin
        logic [31:0] busy;
        reg_read(REG_STATUS, busy);
        // software may hold the bus for one access ahead of this read, so the read is judged
        // only when it completed by the release, which the soft reset always outlasts
        if (mix_dp_release_at.size() > releases && cycle > mix_dp_release_at[releases])
          $display("%0d: STATUS read behind the soft-reset write completed after the release, not judged",
                   cycle);
        else
          check(busy[STATUS_SOFT_BUSY], $sformatf(
                "%0d: STATUS.SOFT_BUSY 0 in the read behind the soft-reset write (STATUS 0x%08h)",
                cycle, busy));
        mix_busy_read = 1'b1;
      end
    join_none
    start = cycle;
    while (slot_tready && cycle - start < 100_000) @(posedge clk);
    check(!slot_tready, "soft reset: datapath reset not seen at the slot input");
    while (!slot_tready && cycle - start < 100_000) @(posedge clk);
    mix_release.push_back(cycle);
    while (!mix_busy_read) @(posedge clk);
    reg_wait(REG_CTRL, CTRL_SOFT_RESET, 0, 20_000, "CTRL.SOFT_RESET cleared");
    reg_check(REG_CTRL, 32'hFFFF_FFFF, CTRL_ENABLE | (mix_loopback ? CTRL_LOOPBACK : 32'h0),
              "CTRL after the soft reset");
    reg_read(REG_NEXT_SEQ, data);
    upto = data[15:0];
    mix_lost_upto.push_back(upto);
    mix_resetting = 1'b0;
    if (mix_loopback) begin
      reg_read(REG_CNT_ENC_FRAMES, data);
      mix_whole_sent.push_back(data);
    end

    // no codeword accepted since the read ahead of the write means that no job ended by its count
    // there, so the head job then ended at the reset. Otherwise the head may have ended by its
    // count, and the job behind it at the reset.
    if (head >= 0 && upto == next_before) begin
      mix_end_kind[int'(queue_before[15:8])] = int'(END_SOFT_RESET);
      if (head + 1 < mix_plan.size()) mix_end_kind.delete(int'(mix_plan[head+1].job.id));
    end
    reg_read(REG_IRQ_STATUS, seen);
    check(((seen | mix_irq_seen) & 32'(1 << IRQ_SOFT_DONE)) != 0,
          "IRQ_STATUS.SOFT_DONE after the soft reset");

    // the job that waited at the reset is the head now, and has accepted nothing
    reg_read(REG_JOB_STATUS, data);
    reg_read(REG_STATUS, status);
    check(status[STATUS_ACTIVE] == (data[1:0] != 0), $sformatf(
          "STATUS.JOB_ACTIVE %0b after the soft reset with JOB_STATUS 0x%08h", status[STATUS_ACTIVE],
          data));
    if (upto == next_before) begin
      if (queue_before[1:0] != 0)
        check(data[26:16] == {1'b1, 2'(END_SOFT_RESET), queue_before[15:8]} &&
              data[1:0] == queue_before[1:0] - 2'd1, $sformatf(
              "JOB_STATUS 0x%08h after the soft reset, 0x%08h before it: the head job ends at the reset",
              data, queue_before));
      else
        check(data == queue_before, $sformatf(
              "JOB_STATUS 0x%08h after the soft reset with the queue empty, 0x%08h before it", data,
              queue_before));
      check((seen[IRQ_JOB_END] || mix_irq_seen[IRQ_JOB_END]) == (queue_before[1:0] != 0), $sformatf(
            "IRQ_STATUS.JOB_END %0b after the soft reset, acknowledged before it, with %0d jobs queued",
            seen[IRQ_JOB_END] || mix_irq_seen[IRQ_JOB_END], queue_before[1:0]));
    end else if (queue_before[1:0] != 0) begin
      bit head_at_reset;
      bit next_at_reset;
      bit count_only;
      $display("%0d: NEXT_SEQ %0d before the soft-reset write and LOST_UPTO %0d: the head job may have ended by its count",
               cycle, next_before, upto);
      head_at_reset = data[26:16] == {1'b1, 2'(END_SOFT_RESET), queue_before[15:8]} &&
          data[1:0] == queue_before[1:0] - 2'd1;
      next_at_reset = queue_before[1:0] == 2 && head + 1 < mix_plan.size() &&
          data[26:16] == {1'b1, 2'(END_SOFT_RESET), mix_plan[head+1].job.id} && data[1:0] == 0;
      count_only = queue_before[1:0] == 1 &&
          data[26:16] == {1'b1, 2'(END_BY_COUNT), queue_before[15:8]} && data[1:0] == 0;
      check(head_at_reset || next_at_reset || count_only, $sformatf(
            "JOB_STATUS 0x%08h after the soft reset, 0x%08h before it", data, queue_before));
      check(seen[IRQ_JOB_END] || mix_irq_seen[IRQ_JOB_END],
            "IRQ_STATUS.JOB_END after the soft reset with a job queued");
    end
    check(data[1:0] <= 1, $sformatf("JOB_STATUS.COUNT %0d after the soft reset", data[1:0]));
    check(data[26], "JOB_STATUS.ENDED after the soft reset");
    if (data[1:0] != 0) begin
      j = mix_index_of(data[15:8]);
      check_eq(j, int'(mix_pushed) - 1, "head job after the soft reset against the last one pushed");
      reg_check(REG_JOB_ACCEPTED, 32'hFFFF_FFFF, 0, "JOB_ACCEPTED of the head job after the soft reset");
      if (j < 0) j = int'(mix_pushed);
    end else begin
      j = int'(mix_pushed);
    end

    // a job of one codeword cannot be the first after the restart, so it is flushed before it
    // takes a codeword, or skipped when not yet pushed
    if (j < mix_plan.size() && mix_plan[j].job.count < 2) begin
      if (data[1:0] != 0) begin
        mix_end_kind[int'(mix_plan[j].job.id)] = int'(END_BY_FLUSH);
        reg_write(REG_JOB_CMD, JOB_CMD_FLUSH);
        reg_check(REG_JOB_STATUS, 32'h07FF_FF03, {5'd0, 1'b1, 2'(END_BY_FLUSH),
                                                  mix_plan[j].job.id, 16'd0},
                  "JOB_STATUS after the flush of a job without codewords");
        $display("%0d: job %0d flushed before its first codeword", cycle, j);
      end else begin
        mix_pushed++;
        $display("%0d: job %0d skipped", cycle, j);
      end
      j++;
    end

    // jobs run again at the end, the first of them with two codewords: those whose frames went
    // unreported, the one that the reset ended before all its frames were sent, and those skipped
    begin
      int first_frame;
      int first_job;
      int copies;
      mix_rerun_from = mix_plan.size();
      first_frame = mix_first_unreported();
      first_job = (first_frame < mix_sent.size()) ? mix_sent_job[first_frame] : j;
      if (fed_before < first_job) first_job = fed_before;
      copies = 0;
      for (int k = first_job; k < j; k++) begin
        mix_job_t entry;
        entry = mix_plan[k];
        entry.job.id = 8'(8'h20 + mix_plan.size());
        if (copies == 0 || entry.job.mode != mix_plan[$].job.mode) entry.job.count = 2;
        mix_plan.push_back(entry);
        copies++;
        $display("job %0d (id 0x%02h): job %0d again, %0d codewords", mix_plan.size() - 1,
                 entry.job.id, k, entry.job.count);
      end
      mix_left_undecoded.push_back(copies != 0);
      if (copies == 0 && j == mix_plan.size()) begin
        mix_job_t entry;
        entry = mix_plan[$];
        entry.job.id = 8'(8'h20 + mix_plan.size());
        entry.job.count = 2;
        mix_plan.push_back(entry);
        $display("job %0d (id 0x%02h): the last job again, 2 codewords", j, entry.job.id);
      end
    end
    $display("%0d: soft reset released at %0d, LOST_UPTO %0d, JOB_STATUS 0x%08h, frames again from job %0d",
             cycle, mix_release[$], upto, data, j);
    mix_fed = j;
    mix_last_fed_mode = -1;
    mix_sync_mode = -1;
    mix_push_on = 1'b1;
    mix_feed_on = 1'b1;
    if (!mix_loopback) feed_on = 1'b1;
  endtask

  // the first frame sent without a record with data so far, frames being reported in order. A
  // record answered after the last release had its response discarded and will be written again
  // as lost to reset, so it does not count.
  function automatic int mix_first_unreported();
    int first;
    first = 0;
    foreach (records[i]) begin
      if (records[i].superseded || !records[i].flag(F_HAS_DATA)) continue;
      if (mix_release.size() != 0 && records[i].cycle > mix_release[$]) continue;
      for (int f = first; f < mix_sent.size(); f++) begin
        if (bytes_differing(records[i].data, mix_sent[f].decided) == 0) begin
          first = f + 1;
          break;
        end
      end
    end
    return first;
  endfunction

  // frames sent since the last soft reset for a job from this one on
  function automatic int unsigned mix_frames_since_reset(input int from);
    int unsigned n;
    n = 0;
    for (int f = mix_marks[$]; f < mix_sent.size(); f++) if (mix_sent_job[f] >= from) n++;
    return n;
  endfunction

  function automatic int unsigned mix_records_with_data();
    int unsigned n;
    n = 0;
    foreach (records[i]) if (!records[i].superseded && records[i].flag(F_HAS_DATA)) n++;
    return n;
  endfunction

  // number of soft resets released before a cycle
  function automatic int mix_resets_before(input longint unsigned at);
    int n;
    n = 0;
    foreach (mix_release[r]) if (mix_release[r] < at) n++;
    return n;
  endfunction

  function automatic bit mix_is_mark(input int g);
    foreach (mix_marks[r]) if (mix_marks[r] == g) return 1'b1;
    return 1'b0;
  endfunction

  // every record against the frames sent: lost-to-reset records only for codewords accepted
  // before a reset and unreported at its release, every other record the next frame sent (past
  // the frames lost to a reset) decoded under its own job
  function automatic void mix_check_records(ref top_record list[$], output int unsigned good,
                                            output int unsigned failed, output int unsigned lost,
                                            output int unsigned min_locks);
    int next;
    int last_mode;
    int last_resets;
    int decoded_pairs[MIX_COMBINATIONS];
    int decoded_jobs[MIX_COMBINATIONS];
    foreach (decoded_pairs[c]) decoded_pairs[c] = 0;
    foreach (decoded_jobs[c]) decoded_jobs[c] = 0;
    good = 0;
    failed = 0;
    lost = 0;
    min_locks = 0;
    next = 0;
    last_mode = -1;
    last_resets = 0;
    mix_frame_reported.delete();
    foreach (mix_sent[f]) mix_frame_reported.push_back(1'b0);
    foreach (list[i]) begin
      int    window;
      int    resets;
      int    g;
      string what;
      what = $sformatf("seq %0d (entry %0d)", list[i].seq(), list[i].entry);
      window = -1;
      foreach (mix_lost_upto[r]) begin
        if (list[i].seq() < mix_lost_upto[r]) begin
          window = r;
          break;
        end
      end
      resets = mix_resets_before(list[i].cycle);
      if (list[i].flag(F_LOST_RESET)) begin
        lost++;
        check(window >= 0 && list[i].cycle > mix_release[window], $sformatf(
              "%s: lost to reset, but not below LOST_UPTO of a reset released before it", what));
        continue;
      end
      if (window >= 0)
        check(list[i].cycle <= mix_release[window], $sformatf(
              "%s: below LOST_UPTO %0d and reported normally after that reset", what,
              mix_lost_upto[window]));
      if (list[i].flag(F_GOOD)) good++;
      else failed++;

      g = -1;
      for (int f = next; f < mix_sent.size(); f++) begin
        if (bytes_differing(list[i].data, mix_sent[f].decided) == 0 &&
            mix_plan[mix_sent_job[f]].job.id == list[i].status[2]) begin
          g = f;
          break;
        end
      end
      check(g >= 0, $sformatf("%s: frame bytes match the model's decisions of no later frame sent",
                              what));
      if (g < 0) continue;
      mix_frame_reported[g] = 1'b1;
      decoded_pairs[mix_sent[g].mode * 2 + mix_sent[g].rate]++;
      decoded_jobs[mix_plan[mix_sent_job[g]].origin]++;
      if (g != next)
        check(mix_is_mark(g), $sformatf(
              "%s: frames %0d to %0d have no record, and no soft reset came after them", what,
              next, g - 1));
      foreach (mix_marks[r]) begin
        if (g >= mix_marks[r])
          check(list[i].cycle > mix_release[r], $sformatf(
                "%s: frame %0d sent after soft reset %0d reported before its release", what, g, r));
        else
          check(list[i].cycle <= mix_release[r], $sformatf(
                "%s: frame %0d sent before soft reset %0d reported after its release", what, g, r));
      end
      check_decoded(list[i], mix_sent[g], mix_plan[mix_sent_job[g]].job, list[i].seq(), $sformatf(
                    "%s, frame %0d of job %0d, %s", what, g, mix_sent_job[g], mode_name(
                    mix_sent[g].mode, mix_sent[g].rate)));
      // each new order, and the first decode after a reset, needs a lock of its own
      if (mix_sent[g].mode != last_mode || resets != last_resets) min_locks++;
      last_mode = mix_sent[g].mode;
      last_resets = resets;
      next = g + 1;
    end
    check_eq(next, mix_sent.size(), "frames decoded, up to the last one sent");

    // every order and rate, and every job of the sequence, decoded whatever the reset cut
    $display("mix: records with data by order and rate %p, by job of the sequence %p",
             decoded_pairs, decoded_jobs);
    foreach (decoded_pairs[c])
      check(decoded_pairs[c] > 0, $sformatf("no record with data at %s", mode_name(c / 2, c % 2)));
    foreach (decoded_jobs[c])
      check(decoded_jobs[c] > 0, $sformatf("job %0d (%s) decoded no codeword", c, mode_name(
            mix_plan[c].job.mode, mix_plan[c].job.rate)));
  endfunction

  // each soft reset against the records around it: the frames sent before it without a record
  // are its lost-to-reset records, at most one provisional codeword and the frames not wholly
  // taken by the ingest; the first bursts after the release are the status bursts of the lost
  // records; and a record written twice into one entry had its first response discarded by a reset
  function automatic void mix_check_resets(ref top_record list[$]);
    check_eq(mix_dp_release_at.size(), mix_marks.size(), "datapath resets seen against soft resets");
    check_eq(mix_whole_sent.size(), mix_marks.size(), "testbench: frames taken whole at each reset");
    foreach (mix_marks[r]) begin
      int unsigned     skipped;
      int unsigned     lost;
      int unsigned     partial;
      int unsigned     first_after;
      longint unsigned from;
      longint unsigned upto;
      if (r >= mix_dp_release_at.size() || r >= mix_whole_sent.size()) break;
      from = mix_dp_release_at[r];
      upto = (r + 1 < mix_dp_release_at.size()) ? mix_dp_release_at[r+1] : 64'hFFFF_FFFF_FFFF_FFFF;
      skipped = 0;
      for (int f = (r > 0) ? mix_marks[r-1] : 0; f < mix_marks[r]; f++)
        if (!mix_frame_reported[f]) skipped++;
      lost = 0;
      foreach (list[i])
        if (list[i].flag(F_LOST_RESET) && list[i].cycle >= from && list[i].cycle < upto) lost++;
      check(mix_whole_sent[r] <= mix_marks[r], $sformatf(
            "soft reset %0d: %0d frames taken whole with %0d sent", r, mix_whole_sent[r],
            mix_marks[r]));
      partial = (mix_marks[r] - mix_whole_sent[r]) -
          ((r > 0) ? mix_marks[r-1] - mix_whole_sent[r-1] : 0);
      $display("soft reset %0d: %0d frames sent before it without a record, %0d lost-to-reset records, %0d frames not taken whole",
               r, skipped, lost, partial);
      check(lost <= skipped && skipped <= lost + 1 + partial, $sformatf(
            "soft reset %0d: %0d frames without a record against %0d lost-to-reset records, one provisional codeword and %0d frames not taken whole",
            r, skipped, lost, partial));

      first_after = 0;
      while (first_after < mix_aw_taken.size() && mix_aw_taken[first_after] < from) first_after++;
      for (int k = 0; k < int'(lost); k++) begin
        int unsigned b;
        b = first_after + k;
        if (b >= mix_aw_taken.size() || mix_aw_taken[b] >= upto) begin
          fail($sformatf("soft reset %0d: burst %0d of the lost-to-reset records missing", r, k));
          break;
        end
        check(mix_aw_taken_addr[b][10:0] == 11'(STATUS_OFFSET) && mix_aw_taken_len[b] == 8'd1,
              $sformatf("soft reset %0d: burst %0d after the release at 0x%0h, %0d beats, is not a status burst of a lost-to-reset record",
                        r, k, mix_aw_taken_addr[b], mix_aw_taken_len[b] + 1));
      end
    end

    foreach (records[i]) begin
      longint unsigned status_aw;
      longint unsigned address;
      bit              discarded;
      if (!records[i].superseded) continue;
      check(i + 1 < records.size() && records[i+1].flag(F_LOST_RESET) &&
            records[i+1].seq() == records[i].seq(), $sformatf(
            "entry %0d seq %0d: status written again, not by the lost-to-reset record of its seq",
            records[i].entry, records[i].seq()));
      address = ring_base + longint'(records[i].entry) * ENTRY_BYTES + STATUS_OFFSET;
      status_aw = 0;
      foreach (mix_aw_taken[k])
        if (mix_aw_taken_addr[k] == 40'(address) && mix_aw_taken[k] < records[i].cycle)
          status_aw = mix_aw_taken[k];
      // the response is discarded when it returns after the release of the first reset behind
      // its address
      discarded = 1'b0;
      foreach (mix_dp_start_at[r]) begin
        if (mix_dp_start_at[r] > status_aw) begin
          discarded = r < mix_dp_release_at.size() && records[i].cycle >= mix_dp_release_at[r];
          break;
        end
      end
      check(discarded, $sformatf(
            "entry %0d seq %0d: status address at %0d and response at %0d, written again with no soft reset between",
            records[i].entry, records[i].seq(), status_aw, records[i].cycle));
    end
  endfunction

  // no burst into an entry, by its address or by a write beat ahead of it, while the ring is full
  // under the RING_RD_IDX written before that cycle
  function automatic void mix_check_ring_full();
    int unsigned waits;
    check_eq(mix_w_first.size(), mix_aw_raise.size(), "bursts with write data against addresses");
    waits = 0;
    foreach (mix_aw_raise[k]) begin
      longint unsigned first;
      int unsigned     entry;
      int unsigned     read_index;
      first = mix_aw_raise[k];
      if (k < mix_w_first.size() && mix_w_first[k] < first) first = mix_w_first[k];
      entry = int'((longint'(mix_aw_raise_addr[k]) - ring_base) / ENTRY_BYTES);
      read_index = 0;
      foreach (mix_rd_write_at[w])
        if (mix_rd_write_at[w] < first) read_index = mix_rd_write_value[w];
      if ((entry + 2) % ring_entries == read_index) waits++;
      check((entry + 1) % ring_entries != read_index, $sformatf(
            "%0d: burst at 0x%0h into entry %0d with RING_RD_IDX %0d, the ring full", first,
            mix_aw_raise_addr[k], entry, read_index));
    end
    $display("mix: %0d bursts, %0d RING_RD_IDX writes, %0d bursts into the last free entry",
             mix_aw_raise.size(), mix_rd_write_at.size(), waits);
  endfunction

  task automatic test_mix();
    localparam logic [11:0] REG_CNT_AXI_ERR = 12'h13C;
    localparam logic [11:0] REG_CNT_BRESP_TIMEOUT = 12'h140;
    string           path;
    int unsigned     reset_after;
    int              tail_from;
    int unsigned     tail_frames;
    int unsigned     tail_after;
    logic     [31:0] tail_rng;
    int unsigned     resets;
    bit              chain;
    bit              chain_needed;
    string           among;
    string           reached;
    int unsigned     count;
    int unsigned     good;
    int unsigned     failed;
    int unsigned     lost;
    int unsigned     min_locks;
    int unsigned     crc_fail;
    int unsigned     iter_hist[17];
    longint unsigned start;
    top_record       list[$];
    logic     [31:0] data;
    logic     [31:0] counted;

    path = "loopback";
    void'($value$plusargs("path=%s", path));
    check(path == "loopback" || path == "slot", $sformatf("unknown path %s", path));
    mix_loopback = path == "loopback";
    mix_rng = rng_next(32'(seed) * 32'h2C1B_3C6D + 32'h1F);
    mix_chaos_rng = rng_next(mix_rng ^ 32'h5A5A_0F0F);
    u_watchdog.set_limit(600_000);

    // the run's plan: jobs, ring size, resets, interface timing
    mix_make_plan();
    mix_rng = rng_next(mix_rng);
    setup_ring(2 + mix_rng % 3);
    mix_rng = rng_next(mix_rng);
    tail_rng = mix_rng;
    mix_rng = rng_next(mix_rng);
    reset_after = 3 + mix_rng % 4;
    mix_chaos_scale = mix_loopback ? 1 : 4;
    mix_rng = rng_next(mix_rng);
    axi_random(60 + mix_rng % 41, (mix_rng >> 8) % 60, (mix_rng >> 16) % 100);
    mix_rng = rng_next(mix_rng);
    u_data_source.gap_percent = mix_rng % 30;
    u_slot_source.gap_percent = 0;

    // a third reset on about half the seeds, drawn apart from the stream above so that the runs
    // up to the second reset stay as they were
    resets = (rng_next(tail_rng ^ 32'h3C96_A55A) % 2 == 0) ? 3 : 2;
    chain_needed = $test$plusargs("mix_chain");
    $display("mix: %s input, %0d jobs, ring of %0d entries, %0d soft resets, the first after %0d records",
             path, mix_plan.size(), ring_entries, resets, reset_after);

    mix_watch = 1'b1;
    mix_rng = rng_next(mix_rng);
    reg_write(REG_IRQ_ENABLE, mix_rng & IRQ_DEFINED);
    reg_write(REG_IRQ_STATUS, IRQ_DEFINED);
    set_ctrl(1'b1, mix_loopback);
    fork
      mix_software();
      mix_feeder();
      mix_chaos();
    join_none
    mix_push_on = 1'b1;
    mix_sw_on = 1'b1;
    mix_chaos_on = 1'b1;
    mix_feed_on = 1'b1;
    if (!mix_loopback) feed_on = 1'b1;

    start = cycle;
    while (mix_records_with_data() < reset_after && mix_fed < mix_plan.size() &&
           cycle - start < 2_000_000)
      @(posedge clk);
    mix_soft_reset();

    // each later soft reset follows a drawn number of the frames of the jobs run again, or of the
    // last job when none runs again, so that it can cut into their codewords in flight
    for (int r = 1; r < int'(resets); r++) begin
      tail_from = (mix_rerun_from < mix_plan.size()) ? mix_rerun_from : mix_plan.size() - 1;
      tail_frames = 0;
      for (int k = tail_from; k < mix_plan.size(); k++) tail_frames += mix_plan[k].job.count;
      tail_after = 1 + tail_rng % tail_frames;
      $display("mix: soft reset %0d after frame %0d of the %0d from job %0d on", r, tail_after,
               tail_frames, tail_from);
      start = cycle;
      while (mix_frames_since_reset(tail_from) < tail_after && mix_fed < mix_plan.size() &&
             cycle - start < 2_000_000)
        @(posedge clk);
      mix_soft_reset();
      tail_rng = rng_next(tail_rng);
    end

    // a reset among the jobs run again after one that came among the reruns of the reset before
    chain = 1'b0;
    for (int r = 2; r < mix_among_rerun.size(); r++)
      if (mix_among_rerun[r] && mix_among_rerun[r-1]) chain = 1'b1;
    among = "";
    foreach (mix_among_rerun[r]) if (mix_among_rerun[r]) among = $sformatf("%s %0d", among, r);
    if (among == "") among = " none";
    reached = "not reached";
    if (chain) reached = "reached";
    $display("mix: %0d soft resets, those among the jobs that the reset before left undecoded:%s, a reset among reruns of reruns %s",
             mix_marks.size(), among, reached);
    if (chain_needed)
      check(chain, "mix: no soft reset among the jobs run again after a reset among reruns");

    // every job fed, every frame taken and every record written
    start = cycle;
    while (mix_fed < mix_plan.size() && cycle - start < 3_000_000) @(posedge clk);
    check_eq(mix_fed, mix_plan.size(), "jobs fed");
    if (mix_loopback) begin
      while (u_data_source.pending() != 0 && cycle - start < 3_000_000) @(posedge clk);
    end else begin
      feed_wait_empty(400_000);
    end
    reg_wait(REG_JOB_STATUS, 32'h07FF_0003, {5'd0, 1'b1, 2'(END_BY_COUNT), mix_plan[$].job.id, 16'd0},
             1_000_000, "end of the last job by its count");
    drain_records(600_000, count);
    mix_chaos_on = 1'b0;
    u_memory.stall_w(0);
    u_memory.stall_b(0);
    u_memory.stall_aw(0);
    mix_sw_on = 1'b0;
    while (mix_sw_busy) @(posedge clk);
    mix_push_on = 1'b0;
    mix_service(1'b1);
    apb_idle();

    check_sequence(0, 0, count, list);
    mix_check_records(list, good, failed, lost, min_locks);
    mix_check_resets(list);
    mix_check_ring_full();
    crc_fail = 0;
    foreach (iter_hist[k]) iter_hist[k] = 0;
    foreach (mix_sent[f]) begin
      if (!mix_sent[f].crc) crc_fail++;
      iter_hist[mix_sent[f].iters]++;
    end
    $display("mix: %0d frames sent, %0d records (%0d good, %0d failed, %0d lost to reset), %0d frames failing their CRC in the model",
             mix_sent.size(), count, good, failed, lost, crc_fail);
    $display("mix: model iterations per frame %p", iter_hist);
    $display("mix: %0d IRQ_STATUS reads (o_irq high in %0d), %0d STATUS reads, %0d ring reads, %0d entries read",
             mix_irq_reads, mix_irq_high, mix_status_reads, mix_ring_reads, mix_consumed);
    check(mix_irq_reads > 20 && mix_status_reads > 5, "too few IRQ_STATUS or STATUS reads");

    // the ring went round, and software read every entry once
    check(count > ring_entries, "the ring did not wrap");
    check_eq(mix_consumed, count, "ring entries read against the records");
    reg_check(REG_RING_WR_IDX, 32'hFFFF_FFFF, count % ring_entries, "RING_WR_IDX at the end");

    // counters and state at the end
    reg_check(REG_CNT_RECORDS, 32'hFFFF_FFFF, count, "CNT_RECORDS");
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, "CNT_DROP_CW");
    reg_check(REG_CNT_DROP_BEAT, 32'hFFFF_FFFF, 0, "CNT_DROP_BEAT");
    reg_check(REG_CNT_ENC_LEN_ERR, 32'hFFFF_FFFF, 0, "CNT_ENC_LEN_ERR");
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 0, "CNT_LOCK_LOSS");
    reg_read(REG_CNT_GOOD, counted);
    check(counted >= good && counted <= good + lost, $sformatf(
          "CNT_GOOD %0d with %0d good records and %0d lost to reset", counted, good, lost));
    reg_read(REG_CNT_FAILED, data);
    check(data >= failed && counted + data <= good + failed + lost, $sformatf(
          "CNT_FAILED %0d with %0d failed records, %0d lost to reset and CNT_GOOD %0d", data,
          failed, lost, counted));
    reg_read(REG_CNT_LOCK, data);
    $display("mix: CNT_LOCK %0d, at least %0d from the records, at most %0d from the jobs fed", data,
             min_locks, mix_mode_starts);
    check(data >= min_locks && data <= mix_mode_starts, $sformatf(
          "CNT_LOCK %0d outside %0d to %0d", data, min_locks, mix_mode_starts));
    if (mix_loopback) begin
      reg_read(REG_CNT_ENC_FRAMES, data);
      check(data >= good + failed && data <= mix_sent.size(), $sformatf(
            "CNT_ENC_FRAMES %0d with %0d records decoded and %0d frames sent", data,
            good + failed, mix_sent.size()));
      check_eq(tx_beats_seen, 0, "tx beats offered in loopback");
    end
    if (!mix_loopback) reg_check(REG_CNT_ENC_FRAMES, 32'hFFFF_FFFF, 0, "CNT_ENC_FRAMES on the slot input");

    // overflows from the model: every record with data, and at most the frames without a record
    begin
      int unsigned reported;
      int unsigned unreported;
      reported = 0;
      unreported = 0;
      foreach (list[i]) if (!list[i].flag(F_LOST_RESET) && list[i].flag(F_OVERFLOW)) reported++;
      foreach (mix_sent[f]) if (!mix_frame_reported[f] && mix_sent[f].ovf != 0) unreported++;
      reg_read(REG_CNT_OVF_CW, data);
      $display("mix: CNT_OVF_CW %0d, %0d records with overflows, %0d frames without a record overflowing in the model",
               data, reported, unreported);
      check(data >= reported && data <= reported + unreported, $sformatf(
            "CNT_OVF_CW %0d outside %0d to %0d", data, reported, reported + unreported));
    end

    // no error of any kind in the mix: no injection, responses all OKAY and far inside the limits
    reg_check(REG_CNT_CH_SEC, 32'hFFFF_FFFF, 0, "CNT_CH_SEC");
    reg_check(REG_CNT_CH_DED, 32'hFFFF_FFFF, 0, "CNT_CH_DED");
    reg_check(REG_CNT_EXT_SEC, 32'hFFFF_FFFF, 0, "CNT_EXT_SEC");
    reg_check(REG_CNT_EXT_DED, 32'hFFFF_FFFF, 0, "CNT_EXT_DED");
    reg_check(REG_CNT_WDOG_CW, 32'hFFFF_FFFF, 0, "CNT_WDOG");
    reg_check(REG_CNT_AXI_ERR, 32'hFFFF_FFFF, 0, "CNT_AXI_ERR");
    reg_check(REG_CNT_BRESP_TIMEOUT, 32'hFFFF_FFFF, 0, "CNT_BRESP_TIMEOUT");
    reg_check(REG_NEXT_SEQ, 32'hFFFF_FFFF, count, "NEXT_SEQ");
    reg_check(REG_OLDEST_SEQ, 32'hFFFF_FFFF, count, "OLDEST_SEQ");
    reg_check(REG_JOB_STATUS, 32'hFFFF_FFFF, {5'd0, 1'b1, 2'(END_BY_COUNT), mix_plan[$].job.id,
                                              16'd0}, "JOB_STATUS after the last job");
    reg_check(REG_JOB_ACCEPTED, 32'hFFFF_FFFF, 0, "JOB_ACCEPTED with the queue empty");
    reg_check(REG_STATUS, 32'hFFFF_FFFF, SYNC_LOCK, "STATUS at the end");
    reg_read(REG_IRQ_STATUS, data);

    // every IRQ_STATUS read of the run, the last included
    $display("mix: IRQ_STATUS bits seen 0x%04h, JOB_END set %0d times after being acknowledged, %0d jobs pushed, %0d STATUS reads between sequence reads (%0d with nothing outstanding), %0d write beats offered in drains",
             mix_irq_all, mix_job_end_sets, mix_pushed, mix_sandwiches, mix_idle_status,
             mix_drain_cleared);
    check((mix_irq_all & IRQ_NEVER_IN_MIX) == 0, $sformatf(
          "IRQ_STATUS bits 0x%04h set in the run (JOB_REJECT, LOSS, DROP, ECC, AXI_ERR, TIMEOUT, WDOG_STUCK or ENC_LEN_ERR)",
          mix_irq_all & IRQ_NEVER_IN_MIX));
    check((mix_irq_all & IRQ_ALWAYS_IN_MIX) == IRQ_ALWAYS_IN_MIX, $sformatf(
          "IRQ_STATUS bits 0x%04h never seen (RECORD, JOB_END, LOCK, SOFT_DONE)",
          ~mix_irq_all & IRQ_ALWAYS_IN_MIX));
    check(mix_job_end_sets >= 1 && mix_job_end_sets <= mix_pushed, $sformatf(
          "IRQ_STATUS.JOB_END set %0d times after an acknowledgement with %0d jobs", mix_job_end_sets,
          mix_pushed));
    free_frames(mix_sent);
  endtask

  // a codeword dropped for want of a channel buffer just before an order change on the slot input.
  // The job of the old order stays one short and takes, in FLYWHEEL, the codeword at the old
  // position from the next order's frames, and the next order's first codeword is then the last
  // of the stream and waits for the marker after it. An input gap behind the first order change
  // leaves the correlator restart armed after the change.
  task automatic test_drop_order();
    top_frame    frames[$];
    top_frame    flywheel;
    top_record   list[$];
    job_t        slow;
    job_t        short_job;
    job_t        next;
    u_watchdog.set_limit(400_000);

    // a fixed 8 iterations at M = 64 keep two buffers busy across two M = 32 frames
    slow = make_job(8'h51, 8, 0, apz_m_nominal_scale(ks_working(RATE_12), kb_of(MODE_M64)),
                    apz_m_nominal_erase(ks_working(RATE_12)), 2, MODE_M64, RATE_12);
    short_job = make_job(8'h52, 4, 1, apz_m_nominal_scale(ks_working(RATE_12), kb_of(MODE_M32)),
                         apz_m_nominal_erase(ks_working(RATE_12)), 2, MODE_M32, RATE_12);
    next = make_job(8'h53, 4, 1, apz_m_nominal_scale(ks_working(RATE_12), kb_of(MODE_M16)),
                    apz_m_nominal_erase(ks_working(RATE_12)), 2, MODE_M16, RATE_12);
    for (int f = 0; f < 8; f++) begin
      int mode;
      mode = (f < 2) ? MODE_M64 : (f < 4) ? MODE_M32 : MODE_M16;
      frames.push_back(new_frame(seed * 100 + f, 0, 0, mode, RATE_12));
    end
    frames[0].decode(slow);
    frames[1].decode(slow);
    frames[2].decode(short_job);
    frames[6].decode(next);
    frames[7].decode(next);

    // the M = 32 reading of frames 4 and 5 from the expected position after frame 3
    flywheel = new_frame(seed * 100 + 99, 0, 0, MODE_M32, RATE_12);
    for (int beat = 0; beat < frame_beats(MODE_M32); beat++) begin
      int f;
      int b;
      f = (beat < frame_beats(MODE_M16)) ? 4 : 5;
      b = beat - ((f == 4) ? 0 : frame_beats(MODE_M16));
      for (int lane = 0; lane < LANES; lane++)
        apz_m_set_rx(flywheel.h, beat, lane, apz_m_rx_count(frames[f].h, b, lane),
                     apz_m_rx_erased(frames[f].h, b, lane));
    end
    flywheel.decode(short_job);
    $display("flywheel codeword: model iterations %0d, crc %0b", flywheel.iters, flywheel.crc);
    check(!flywheel.crc, "input: the flywheel codeword passes its CRC in the model");

    axi_random(100, 0, 0);
    u_slot_source.gap_percent = 0;
    setup_ring(8);
    set_sync(MODE_M64);
    push_job(slow);
    push_job(short_job);
    reg_write(REG_CTRL, CTRL_ENABLE);
    fork
      ring_consumer();
    join_none
    start_consumer();

    // two M = 64 frames and an input gap behind them, then the M = 32 job's provisional first
    // frame and the frame dropped
    for (int f = 0; f < 2; f++) feed_frame(frames[f].h);
    feed_on = 1'b1;
    reg_wait(REG_JOB_STATUS, 32'h0000_FF03, {16'd0, short_job.id, 8'd1}, 40_000,
             "M = 32 job at the head");
    set_sync(MODE_M32);
    push_job(next);
    feed_wait_empty(30_000);
    wait_cycles(100);
    for (int f = 2; f < 4; f++) feed_frame(frames[f].h);
    feed_wait_empty(30_000);
    wait_cycles(200);
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 1, "CNT_DROP_CW after the fourth frame");
    reg_check(REG_CNT_DROP_BEAT, 32'hFFFF_FFFF, codeword_beats(MODE_M32),
              "CNT_DROP_BEAT after the fourth frame");
    reg_check(REG_NEXT_SEQ, 32'hFFFF, 3, "NEXT_SEQ after the fourth frame");
    reg_check(REG_JOB_ACCEPTED, 32'hFFFF_FFFF, 1, "JOB_ACCEPTED of the M = 32 job");
    wait_records(2, 200_000, "records of the M = 64 job");

    // M = 16 frames from the expected M = 32 position: a miss there, and FLYWHEEL takes the
    // codeword at the old position for the job one short
    for (int f = 4; f < 7; f++) feed_frame(frames[f].h);
    reg_wait(REG_JOB_STATUS, 32'h0000_FF03, {16'd0, next.id, 8'd1}, 20_000,
             "M = 16 job at the head");
    set_sync(MODE_M16);
    feed_wait_empty(60_000);
    wait_records(4, 200_000, "records up to the flywheel codeword");
    wait_cycles(20_000);
    check_eq(records_valid(), 4, "records before the marker after the last frame");
    reg_check(REG_NEXT_SEQ, 32'hFFFF, 4, "NEXT_SEQ before the marker after the last frame");
    reg_check(REG_JOB_ACCEPTED, 32'hFFFF_FFFF, 0, "JOB_ACCEPTED before the marker after the last frame");
    reg_check(REG_STATUS, 32'h3, SYNC_VERIFY, "STATUS.SYNC with the last codeword provisional");

    // the next frame's marker commits it
    feed_frame(frames[7].h);
    wait_records(6, 200_000, "records after the next frame");
    consumer_stop();
    wait_cycles(50);

    check_sequence(0, 0, 6, list);
    check_decoded(list[0], frames[0], slow, 0, "seq 0, M = 64");
    check_decoded(list[1], frames[1], slow, 1, "seq 1, M = 64");
    check_decoded(list[2], frames[2], short_job, 2, "seq 2, M = 32 provisional");
    check_decoded(list[3], flywheel, short_job, 3, "seq 3, M = 32 flywheel codeword");
    check_decoded(list[4], frames[6], next, 4, "seq 4, M = 16 at the marker after it");
    check_decoded(list[5], frames[7], next, 5, "seq 5, M = 16 in LOCK");
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 1, "CNT_DROP_CW");
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 3, "CNT_LOCK");
    reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, 0, "CNT_LOCK_LOSS");
    reg_check(REG_CNT_RECORDS, 32'hFFFF_FFFF, 6, "CNT_RECORDS");
    reg_check(REG_JOB_STATUS, 32'h07FF_00FF, {5'd0, 1'b1, 2'd0, next.id, 16'd0},
              "JOB_STATUS after the M = 16 job's count");
    free_frames(frames);
    apz_m_free(flywheel.h);
  endtask
