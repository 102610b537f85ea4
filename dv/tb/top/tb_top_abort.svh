  // aborts that meet codewords of the aborted job still waiting in the channel store
  localparam int ABORT_TWICE = 0;
  localparam int ABORT_BEHIND = 1;
  localparam int ABORT_OTHER = 2;

  // where a codeword was at an abort
  localparam int AT_NOT_ACCEPTED = 0;
  localparam int AT_FILLING = 1;
  localparam int AT_WAITING = 2;
  localparam int AT_DECODING = 3;
  localparam int AT_DECODED = 4;
  localparam int AT_REPORTED = 5;

  // expected outcome of a codeword
  localparam int EXPECT_MODEL = 0;
  localparam int EXPECT_NO_DECODE = 1;
  localparam int EXPECT_CANCELLED = 2;
  localparam int EXPECT_EITHER = 3;

  // a start or end this close to an abort leaves its order against the abort open
  localparam int ABORT_MARGIN = 16;

  class abort_event;
    longint unsigned cycle;
    logic [7:0]      id;
    longint unsigned beats;
    int              at[$];
  endclass

  bit              abort_watch = 1'b0;
  longint unsigned abort_commit[int];
  longint unsigned abort_start[int];
  longint unsigned abort_end[int];
  int              abort_outer_done[int];
  int              abort_iters[int];
  int              abort_outer_seq = -1;

  // commits, first inner passes and outer pass ends, taken from the extrinsic checker's ports
  always @(posedge clk) begin
    if (abort_watch && rst_n) begin
      if (u_dut.u_ext_check.i_fe_commit)
        abort_commit[int'(u_dut.u_ext_check.i_fe_desc.seq)] = cycle;
      if (u_dut.u_ext_check.i_out_done && abort_outer_seq >= 0) begin
        if (!abort_outer_done.exists(abort_outer_seq)) abort_outer_done[abort_outer_seq] = 0;
        abort_outer_done[abort_outer_seq]++;
        if (abort_iters.exists(abort_outer_seq) &&
            abort_outer_done[abort_outer_seq] == abort_iters[abort_outer_seq])
          abort_end[abort_outer_seq] = cycle;
      end
      if (u_dut.u_ext_check.i_in_start && u_dut.u_ext_check.i_in_first)
        abort_start[int'(u_dut.u_ext_check.i_in_desc.seq)] = cycle;
      if (u_dut.u_ext_check.i_out_start) abort_outer_seq = int'(u_dut.u_ext_check.i_out_desc.seq);
    end
  end

  function automatic string abort_at_name(input int at);
    case (at)
      AT_NOT_ACCEPTED: return "not accepted";
      AT_FILLING: return "filling";
      AT_WAITING: return "received, decode not started";
      AT_DECODING: return "decoding";
      AT_DECODED: return "decode ended, record not written";
      default: return "reported";
    endcase
  endfunction

  function automatic string abort_expect_name(input int outcome);
    case (outcome)
      EXPECT_MODEL: return "model result";
      EXPECT_NO_DECODE: return "ABORTED without a decode";
      EXPECT_CANCELLED: return "ABORTED with the decode cancelled";
      default: return "model result or ABORTED";
    endcase
  endfunction

  function automatic bit abort_near(input longint unsigned a, input longint unsigned b);
    return (a > b ? a - b : b - a) <= ABORT_MARGIN;
  endfunction

  // the place of every codeword at the abort, from the commits, the slot beats taken, the SISO
  // starts, the outer pass ends and the records seen
  function automatic void abort_place(input abort_event event_seen, ref top_frame frames[$]);
    event_seen.at.delete();
    foreach (frames[s]) begin
      int at;
      if (!abort_commit.exists(s) || abort_commit[s] >= event_seen.cycle) at = AT_NOT_ACCEPTED;
      else if (event_seen.beats < beats_through(frames, s)) at = AT_FILLING;
      else if (!abort_start.exists(s) || abort_start[s] >= event_seen.cycle) at = AT_WAITING;
      else if (!abort_end.exists(s) || abort_end[s] >= event_seen.cycle) at = AT_DECODING;
      else at = AT_DECODED;
      foreach (records[r])
        if (records[r].seq() == s && records[r].cycle < event_seen.cycle) at = AT_REPORTED;
      event_seen.at.push_back(at);
    end
  endfunction

  task automatic abort_job(input logic [7:0] id, ref abort_event events[$],
                           ref top_frame frames[$]);
    abort_event event_seen;
    event_seen = new;
    reg_write(REG_JOB_CMD, JOB_CMD_ABORT | 32'(id) << 8);
    event_seen.cycle = cycle;
    event_seen.id = id;
    event_seen.beats = slot_beats;
    abort_place(event_seen, frames);
    $display("%0d: abort of job 0x%02h, slot beat %0d", cycle, id, slot_beats);
    foreach (frames[s])
      if (event_seen.at[s] != AT_NOT_ACCEPTED)
        $display("  seq %0d: %s", s, abort_at_name(event_seen.at[s]));
    events.push_back(event_seen);
  endtask

  // the outcome the specification gives each codeword for the aborts seen
  function automatic void abort_expected(ref abort_event events[$], ref job_t jobs[$],
                                         ref top_frame frames[$], output int outcome[$]);
    outcome.delete();
    foreach (frames[s]) outcome.push_back(EXPECT_MODEL);
    foreach (events[e]) begin
      foreach (frames[s]) begin
        int  at;
        bit  open;
        if (jobs[s].id != events[e].id || outcome[s] != EXPECT_MODEL) continue;
        at = events[e].at[s];
        open = (abort_start.exists(s) && abort_near(abort_start[s], events[e].cycle)) ||
            (abort_end.exists(s) && abort_near(abort_end[s], events[e].cycle));
        if (at == AT_FILLING || at == AT_WAITING) outcome[s] = EXPECT_NO_DECODE;
        else if (at == AT_DECODING) outcome[s] = EXPECT_CANCELLED;
        if (open && at != AT_NOT_ACCEPTED) outcome[s] = EXPECT_EITHER;
      end
    end
  endfunction

  // the record of one codeword against its expected outcome
  function automatic void abort_check_record(input top_record rec, input top_frame frame,
                                             input job_t job, input int unsigned seq,
                                             input int outcome, input string what);
    logic [7:0] status[STATUS_BYTES];
    case (outcome)
      EXPECT_MODEL: check_decoded(rec, frame, job, seq, what);
      EXPECT_NO_DECODE: begin
        expected_status(job, seq, 0, 1'b0, frame.ovf, 32'(1 << FLAG_ABORTED), 1'b0, status);
        compare_status(rec, status, what);
      end
      EXPECT_CANCELLED: check_stopped_job(rec, frame, job, seq, FLAG_ABORTED, what);
      default: begin
        if (rec.flag(FLAG_ABORTED)) check_stopped_job(rec, frame, job, seq, FLAG_ABORTED, what);
        else check_decoded(rec, frame, job, seq, what);
      end
    endcase
  endfunction

  task automatic abort_check_job_status(input logic [7:0] last_id, input int last_end,
                                        input logic [7:0] head_id, input int count,
                                        input string what);
    reg_check(REG_JOB_STATUS, 32'h07FF_FF03, {5'd0, 1'b1, 2'(last_end), last_id, head_id,
                                               8'(count)}, what);
  endtask

  // the input idles after the batch, so the settling time is counted in cycles
  task automatic abort_wait_fed(ref top_frame frames[$], input int last, input int settle,
                                input string what);
    wait_slot_beats(beats_through(frames, last), 8 * frames[last].shape.frame_beats, what);
    wait_cycles(settle);
  endtask

  // codewords of an aborted job that wait in the channel store behind a long decode of another
  // job, with a second abort or a codeword of another job in front of them
  task automatic test_abort_waiting(input int scenario);
    localparam int KS_WEAK = 500;
    localparam int KB = 10;
    localparam int LIMIT = 16;
    localparam int WEAK = 0;
    // after the last beat of a codeword, for its commit and its last row
    localparam int SETTLE = 300;
    localparam logic [7:0] UNUSED_ID = 8'hEE;
    top_frame     frames [$];
    top_record    list   [$];
    job_t         jobs   [$];
    job_t         first;
    job_t         aborted;
    job_t         second;
    job_t         last;
    abort_event   events [$];
    int           outcome[$];
    int           batch;
    int           total;
    int unsigned  count;
    int unsigned  good;
    string        name;
    u_watchdog.set_limit(800_000);

    case (scenario)
      ABORT_TWICE: name = "abort-twice";
      ABORT_BEHIND: name = "abort-behind";
      default: name = "abort-other";
    endcase

    // first job: a weak codeword at the limit of 16, then clean ones that finish beside it
    first = make_job(8'h51 + 8'(scenario), LIMIT, 1, apz_m_nominal_scale(KS_WEAK, KB),
                     apz_m_nominal_erase(KS_WEAK), (scenario == ABORT_BEHIND) ? 4 : 3);
    aborted = make_job(8'hA1 + 8'(scenario), LIMIT, 1, first.scale, first.erase, 0);
    second = make_job(8'hB1 + 8'(scenario), LIMIT, 1, first.scale, first.erase,
                      (scenario == ABORT_TWICE) ? 0 : 2);
    last = make_job(8'hC1 + 8'(scenario), LIMIT, 1, first.scale, first.erase, 2);
    for (int i = 0; i < first.count; i++) jobs.push_back(first);
    case (scenario)
      ABORT_TWICE: begin
        repeat (2) jobs.push_back(aborted);
        jobs.push_back(second);
        repeat (2) jobs.push_back(last);
      end
      ABORT_BEHIND: begin
        jobs.push_back(aborted);
        repeat (2) jobs.push_back(second);
      end
      default: begin
        repeat (2) jobs.push_back(aborted);
        repeat (2) jobs.push_back(second);
      end
    endcase
    total = jobs.size();
    foreach (jobs[i]) begin
      if (i == WEAK) begin
        frames.push_back(new_frame(seed * 100 + 40 + i, KS_WEAK, KB));
        clean_marker(frames[i].h);
      end else begin
        frames.push_back(new_frame(seed * 100 + 40 + i, 0, 0));
      end
      frames[i].decode(jobs[i]);
      abort_iters[i] = frames[i].iters;
      $display("frame %0d, job 0x%02h: model iterations %0d, crc %0b", i, jobs[i].id,
               frames[i].iters, frames[i].crc);
      if (i == WEAK)
        check(frames[i].iters == LIMIT && !frames[i].crc, $sformatf(
              "input: weak frame %0d passes before the limit", i));
      else
        check(frames[i].iters == 1 && frames[i].crc && frames[i].ovf == 0, $sformatf(
              "input: clean frame %0d not passing at iteration 1", i));
    end

    axi_random(100, 0, 0);
    u_slot_source.gap_percent = 0;
    setup_ring(16);
    set_sync(MODE_M16);
    push_job(first);
    push_job(aborted);
    reg_write(REG_IRQ_STATUS, 32'h1FFF);
    abort_watch = 1'b1;
    reg_write(REG_CTRL, CTRL_ENABLE);
    fork
      ring_consumer();
    join_none
    start_consumer();

    // the first job and the aborted one's codewords, then the input idles
    batch = first.count + ((scenario == ABORT_BEHIND) ? 1 : 2);
    for (int i = 0; i < batch; i++) feed_frame(frames[i].h);
    feed_on = 1'b1;
    wait_job_end(first.id, 8 * frame_beats(MODE_M16), "end of the first job by its count");
    push_job(second);

    case (scenario)
      // the aborted job's codewords wait, the next job takes one and is aborted as well
      ABORT_TWICE: begin
        abort_wait_fed(frames, batch - 1, SETTLE, "aborted job's codewords received");
        reg_check(REG_NEXT_SEQ, 32'hFFFF, batch, "NEXT_SEQ at the first abort");
        abort_job(aborted.id, events, frames);
        abort_check_job_status(aborted.id, END_BY_ABORT, second.id, 1, "JOB_STATUS after the first abort");
        feed_frame(frames[batch].h);
        abort_wait_fed(frames, batch, SETTLE, "next job's codeword received");
        reg_check(REG_NEXT_SEQ, 32'hFFFF, batch + 1, "NEXT_SEQ at the second abort");
        abort_job(second.id, events, frames);
        abort_check_job_status(second.id, END_BY_ABORT, 8'h00, 0, "JOB_STATUS after the second abort");
        check(events[1].at[batch - 1] == AT_WAITING, $sformatf(
              "scenario: seq %0d of the first aborted job is %s at the second abort", batch - 1,
              abort_at_name(events[1].at[batch - 1])));
        push_job(last);
        batch++;
      end
      // the first job's last codeword waits ahead of the aborted job's one
      ABORT_BEHIND: begin
        abort_wait_fed(frames, batch - 1, SETTLE, "aborted job's codeword received");
        reg_check(REG_NEXT_SEQ, 32'hFFFF, batch, "NEXT_SEQ at the abort");
        abort_job(aborted.id, events, frames);
        abort_check_job_status(aborted.id, END_BY_ABORT, second.id, 1, "JOB_STATUS after the abort");
        check(events[0].at[batch - 2] == AT_WAITING && events[0].at[batch - 1] == AT_WAITING,
              $sformatf("scenario: seq %0d is %s and seq %0d is %s at the abort", batch - 2,
                        abort_at_name(events[0].at[batch - 2]), batch - 1,
                        abort_at_name(events[0].at[batch - 1])));
      end
      // an abort of an id that no codeword carries, while the aborted job's last one fills
      default: begin
        wait_slot_beats(beats_through(frames, batch - 2) + frames[batch - 1].shape.frame_beats / 2,
                        8 * frames[batch - 1].shape.frame_beats,
                        "aborted job's last codeword half received");
        reg_check(REG_NEXT_SEQ, 32'hFFFF, batch, "NEXT_SEQ at the abort");
        abort_job(aborted.id, events, frames);
        abort_check_job_status(aborted.id, END_BY_ABORT, second.id, 1, "JOB_STATUS after the abort");
        wait_cycles(SETTLE);
        abort_job(UNUSED_ID, events, frames);
        abort_check_job_status(aborted.id, END_BY_ABORT, second.id, 1,
                               "JOB_STATUS after the abort of an unused id");
        check(events[1].at[batch - 1] == AT_FILLING, $sformatf(
              "scenario: seq %0d is %s at the abort of the unused id", batch - 1,
              abort_at_name(events[1].at[batch - 1])));
      end
    endcase

    // the last job's codewords once the first job is reported, so that no buffer is short
    wait_records(first.count, 40 * frame_beats(MODE_M16), "records of the first job");
    for (int i = batch; i < total; i++) feed_frame(frames[i].h);
    feed_wait_empty(8 * frame_beats(MODE_M16));
    drain_records(300_000, count);
    consumer_stop();
    check_sequence(0, 0, total, list);
    if (list.size() != total) return;

    abort_expected(events, jobs, frames, outcome);
    foreach (list[s]) begin
      string places;
      places = "";
      foreach (events[e])
        places = {places, $sformatf(", at abort %0d (0x%02h) %s", e, events[e].id,
                                    abort_at_name(events[e].at[s]))};
      places = {places, abort_start.exists(s) ? $sformatf(", first inner pass at %0d",
                                                          abort_start[s]) : ", no decode"};
      $display("seq %0d job 0x%02h%s: record at %0d with FLAGS 0x%03h ITERS %0d, expected %s", s,
               jobs[s].id, places, list[s].cycle, list[s].flags(), list[s].iters(),
               abort_expect_name(outcome[s]));
    end
    foreach (list[s])
      abort_check_record(list[s], frames[s], jobs[s], s, outcome[s], $sformatf(
                         "%s seq %0d job 0x%02h", name, s, jobs[s].id));

    good = 0;
    foreach (outcome[s]) if (outcome[s] == EXPECT_MODEL && frames[s].crc) good++;
    reg_check(REG_CNT_GOOD, 32'hFFFF_FFFF, good, "CNT_GOOD");
    reg_check(REG_CNT_FAILED, 32'hFFFF_FFFF, total - good, "CNT_FAILED");
    reg_check(REG_CNT_RECORDS, 32'hFFFF_FFFF, total, "CNT_RECORDS");
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, "CNT_DROP_CW");
    reg_check(REG_NEXT_SEQ, 32'hFFFF, total, "NEXT_SEQ at the end");
    if (scenario == ABORT_TWICE)
      abort_check_job_status(last.id, END_BY_COUNT, 8'h00, 0, "JOB_STATUS at the end");
    else abort_check_job_status(second.id, END_BY_COUNT, 8'h00, 0, "JOB_STATUS at the end");
    abort_watch = 1'b0;
    free_frames(frames);
  endtask
