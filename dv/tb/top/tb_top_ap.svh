  // aperture registers
  localparam logic [11:0] REG_AP_CTRL = 12'h080;
  localparam logic [11:0] REG_AP_STATUS = 12'h084;
  localparam logic [11:0] REG_MARKER_BEAT = 12'h088;
  localparam logic [11:0] REG_AP_DELAY0 = 12'h090;
  localparam logic [11:0] REG_JOB_LLR_AP1 = 12'h0A4;
  localparam logic [11:0] REG_AP_ABSENT_CNT0 = 12'h150;
  localparam logic [11:0] REG_AP_LATE_CNT0 = 12'h160;
  localparam int unsigned IRQ_AP_ABSENT = 13;
  localparam int unsigned MARKER_VALID_BIT = 16;
  localparam int unsigned AP_QUEUE_DEPTH = 8;
  localparam int unsigned AP_LEAD = AP_FORCE_BEATS;
  localparam int unsigned NUMBER_MASK = 16'hFFFF;
  localparam int unsigned AP_ALL = (1 << N_APERTURE) - 1;
  // background in micro photons a slot on every aperture, below the four-aperture overflow limit
  // of the performance analysis, so that overflow stays rare
  localparam int AP_KB = 500;

  // driver of the aperture inputs, which tb_top selects while ap_drive_on is set
  apz_tb_ap_source #(
      .N_APERTURE(N_APERTURE),
      .SEED      (32'd105)
  ) u_ap_source (
      .i_clk   (clk),
      .o_tvalid(ap_drive_tvalid),
      .i_tready(ap_tready),
      .o_tdata (ap_drive_tdata),
      .o_tuser (ap_drive_tuser)
  );

  // a job with the scale and erasure metric of every aperture
  typedef struct {
    job_t base;
    int   scale[N_APERTURE_MAX];
    int   erase[N_APERTURE_MAX];
  } ap_job_t;

  // a frame placed on the combined timeline, with the model's results for it
  class ap_frame;
    int         h;
    int         mode;
    int         rate;
    layout_t    shape;
    int         start;
    // leading beats sent as silence, so that clean input starts inside the frame
    int         skip;
    ap_job_t    job;
    bit         required;
    bit         found;
    int         iters;
    bit         crc;
    int         ovf;
    logic [3:0] absent;
    logic [7:0] decided[];
    int         matched_seq;

    function new(input int handle, input int frame_mode, input int frame_rate);
      h = handle;
      mode = frame_mode;
      rate = frame_rate;
      shape = layout(mode, rate);
      required = 1'b1;
      skip = 0;
      found = 1'b0;
      matched_seq = -1;
    endfunction
  endclass

  // stimulus: frames on a timeline of combined beats, numbered from ap_base, and the path delay of
  // every aperture, which makes its stamped slot x carry combined slot x + delay
  ap_frame         ap_frames[$];
  int              ap_length = 0;
  int              ap_base = 0;
  int              ap_path_delay[N_APERTURE_MAX] = '{0, 0, 0, 0};
  int              ap_cursor[N_APERTURE_MAX];
  int              ap_jump_at[N_APERTURE_MAX][$];
  int              ap_jump_by[N_APERTURE_MAX][$];
  int              ap_erase_aperture[$];
  int              ap_erase_first[$];
  int              ap_erase_last[$];
  bit              ap_feed_on = 1'b0;

  // combiner model, fed from the ports, and the register values it latches
  int              ap_comb = -1;
  bit              ap_watch = 1'b0;
  logic      [3:0] ap_enable_now = 4'b0001;
  int              ap_delay_now[N_APERTURE_MAX] = '{0, 0, 0, 0};
  bit              ap_restart_due = 1'b0;
  longint unsigned ap_restart_at = 0;
  longint unsigned ap_restart_last = 0;
  int unsigned     ap_restarts = 0;
  int unsigned     ap_resets = 0;
  bit              ap_pace_on = 1'b0;

  function automatic int beat_diff(input int x, input int y);
    return int'($signed(16'(x - y)));
  endfunction

  // timeline beat of a number offset from ap_base, the latest one not after near
  function automatic int ap_unwrap(input int offset, input int near);
    int beat;
    beat = offset & NUMBER_MASK;
    while (beat + 65536 <= near) beat += 65536;
    return beat;
  endfunction

  function automatic int floor_div16(input int x);
    return (x >= 0) ? x / 16 : -((15 - x) / 16);
  endfunction

  // sync thresholds for the number of enabled apertures (performance analysis, Marker correlation)
  function automatic int ap_acq_threshold(input int mode, input int count);
    int table_acq[4][4] = '{'{16, 17, 17, 18}, '{14, 15, 15, 16}, '{12, 13, 14, 15},
                            '{11, 12, 13, 14}};
    return table_acq[mode][count-1];
  endfunction

  function automatic int ap_lock_threshold(input int mode, input int count);
    int table_lock[4][4] = '{'{13, 13, 14, 14}, '{10, 11, 12, 12}, '{9, 10, 10, 11},
                             '{8, 9, 10, 11}};
    return table_lock[mode][count-1];
  endfunction

  task automatic ap_set_sync(input int mode, input int count);
    logic slverr;
    u_apb.write(REG_SYNC_ACQ, 32'(ap_acq_threshold(mode, count)) << (8 * mode), 4'(1 << mode),
                slverr);
    check_eq(slverr, 0, "pslverr on the write to SYNC_ACQ");
    u_apb.write(REG_SYNC_LOCK, 32'(ap_lock_threshold(mode, count)) << (8 * mode), 4'(1 << mode),
                slverr);
    check_eq(slverr, 0, "pslverr on the write to SYNC_LOCK");
    reg_write(REG_SYNC_CFG, 32'(LOSS_COUNT << 16));
  endtask

  // model frames

  // every aperture through its own Poisson channel, with the marker sent clean on each
  function automatic ap_frame ap_new_frame(input int frame_seed, input int ks[N_APERTURE_MAX],
                                           input int kb, input int dead = 0,
                                           input int mode = MODE_M16, input int rate = RATE_12);
    int      h;
    ap_frame frame;
    h = apz_m_new(mode + 4, rate, NZ_MAX, LLR_W, SM_W, N_OUTER, WIN_LEN);
    check(h >= 0, "model: no context for the build's parameters");
    apz_m_data_random(h, frame_seed);
    apz_m_encode(h);
    apz_m_ap_enable(h, AP_ALL);
    for (int a = 0; a < N_APERTURE; a++)
      apz_m_channel_ap_micro(h, a, frame_seed * 7 + 3, 1000 * ks[a], kb, 0, 0, dead);
    frame = new(h, mode, rate);
    for (int a = 0; a < N_APERTURE; a++) begin
      for (int beat = 0; beat < frame.shape.marker_beats; beat++) begin
        for (int lane = 0; lane < LANES; lane++)
          apz_m_set_rx_ap(h, a, beat, lane, apz_m_tx_count(h, beat, lane, PULSE), 0);
      end
    end
    return frame;
  endfunction

  function automatic void ap_place(input ap_frame frame, input ap_job_t job);
    frame.start = ap_length;
    frame.job = job;
    ap_frames.push_back(frame);
    ap_length += frame.shape.frame_beats;
  endfunction

  function automatic void ap_silence(input int beats);
    ap_length += beats;
  endfunction

  // an erasure of combined slots first to last (timeline slots) on one aperture, count kept
  function automatic void ap_erase(input int a, input int first, input int last);
    ap_erase_aperture.push_back(a);
    ap_erase_first.push_back(first);
    ap_erase_last.push_back(last);
  endfunction

  function automatic void ap_slot(input int a, input int slot, output int count, output bit erased);
    int beat;
    beat = floor_div16(slot);
    count = 0;
    erased = 1'b0;
    foreach (ap_frames[f]) begin
      if (beat >= ap_frames[f].start && beat < ap_frames[f].start + ap_frames[f].shape.frame_beats)
      begin
        if (beat - ap_frames[f].start < ap_frames[f].skip) break;
        count = apz_m_rx_count_ap(ap_frames[f].h, a, beat - ap_frames[f].start, slot - 16 * beat);
        erased = apz_m_rx_erased_ap(ap_frames[f].h, a, beat - ap_frames[f].start,
                                    slot - 16 * beat) != 0;
        break;
      end
    end
    foreach (ap_erase_aperture[i]) begin
      if (ap_erase_aperture[i] == a && slot >= ap_erase_first[i] && slot <= ap_erase_last[i])
        erased = 1'b1;
    end
  endfunction

  // the next stamped beat of aperture a: beat n of its own timebase holds combined slots
  // 16 n + delay onwards
  function automatic void ap_push_next(input int a);
    logic [63:0] data;
    logic [15:0] erased;
    int          count;
    bit          lane_erased;
    while (ap_jump_at[a].size() != 0 && ap_cursor[a] >= ap_jump_at[a][0]) begin
      ap_cursor[a] += ap_jump_by[a][0];
      void'(ap_jump_at[a].pop_front());
      void'(ap_jump_by[a].pop_front());
    end
    data = '0;
    erased = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      ap_slot(a, 16 * ap_cursor[a] + lane + ap_path_delay[a], count, lane_erased);
      data = set_lane(data, lane, count);
      erased[lane] = lane_erased;
    end
    u_ap_source.push(a, data, erased, 16'(ap_base + ap_cursor[a]));
    ap_cursor[a]++;
  endfunction

  // every aperture starts one beat ahead of the first combined beat it feeds
  function automatic void ap_rewind(input int a, input int from);
    ap_cursor[a] = from - floor_div16(ap_path_delay[a]) - 1;
  endfunction

  function automatic bit ap_fed(input int a);
    return ap_cursor[a] >= ap_length;
  endfunction

  always @(posedge clk) begin
    if (ap_feed_on) begin
      for (int a = 0; a < N_APERTURE; a++) begin
        while (u_ap_source.pending(a) < AP_QUEUE_DEPTH && !ap_fed(a)) ap_push_next(a);
      end
    end
  end

  // an aperture that comes back after a stop carries the present numbers, not the held ones
  function automatic void ap_resume(input int a, input int like);
    u_ap_source.clear(a);
    ap_cursor[a] = ap_cursor[like] - int'(u_ap_source.pending(like)) +
        floor_div16(ap_path_delay[like]) - floor_div16(ap_path_delay[a]);
    u_ap_source.stopped[a] = 1'b0;
  endfunction

  // combiner model, from the beats taken at the ports, the AP_CTRL and AP_DELAY writes and the
  // cycles of datapath reset (the ready bits low)
  function automatic void ap_latch();
    for (int a = 0; a < N_APERTURE; a++)
      apz_m_comb_config(ap_comb, a, int'(ap_enable_now[a]), ap_delay_now[a]);
  endfunction

  always @(posedge clk) begin
    if (ap_watch) begin
      if (ap_tready == '0) begin
        ap_latch();
        apz_m_comb_reset(ap_comb, int'(cycle));
        ap_restart_last = cycle;
        ap_restart_due = 1'b0;
        ap_resets++;
      end else begin
        for (int a = 0; a < N_APERTURE; a++) begin
          if (ap_tvalid[a])
            apz_m_comb_beat(ap_comb, int'(cycle), a, longint'(ap_tdata[a]), int'(ap_tuser[a]));
        end
        if (ap_restart_due && ap_restart_at == cycle) begin
          ap_latch();
          apz_m_comb_restart(ap_comb, int'(cycle));
          ap_restart_last = cycle;
          ap_restart_due = 1'b0;
          ap_restarts++;
        end
      end
      if (rst_n && psel && penable && pwrite) begin
        if (paddr == REG_AP_CTRL) begin
          if (pstrb[0]) ap_enable_now = pwdata[3:0] & 4'(AP_ALL);
          ap_restart_due = 1'b1;
          ap_restart_at  = cycle + 1;
        end
        for (int a = 0; a < N_APERTURE; a++) begin
          if (paddr == REG_AP_DELAY0 + 12'(4 * a)) begin
            logic [8:0] delay;
            delay = 9'(ap_delay_now[a]);
            if (pstrb[0]) delay[7:0] = pwdata[7:0];
            if (pstrb[1]) delay[8] = pwdata[8];
            ap_delay_now[a] = int'(delay);
          end
        end
      end
    end
  end

  // the watcher gives the model the beats of a cycle at its rising edge, in no known order against
  // the test tasks, so a task runs the model from the falling edge
  task automatic ap_run_model();
    @(negedge clk);
    apz_m_comb_run(ap_comb, int'(cycle));
  endtask

  // pauses every aperture at once while three codewords hold the channel buffers
  task automatic ap_pace();
    logic [31:0] next_seq;
    forever begin
      wait_cycles(100);
      if (ap_pace_on && rst_n && ap_tready != '0) begin
        reg_read(REG_NEXT_SEQ, next_seq);
        u_ap_source.hold = ap_pace_on && int'(next_seq[15:0]) - int'(records_valid()) >= 3;
      end else begin
        u_ap_source.hold = 1'b0;
      end
    end
  endtask

  // test setup: the model's combiner starts from the present register values, since no beat
  // has been offered since the hard reset
  task automatic ap_begin(input int unsigned watchdog);
    u_watchdog.set_limit(watchdog);
    ap_comb = apz_m_comb_new(N_APERTURE, COMBINE_LAT);
    check(ap_comb >= 0, "model: no combiner context");
    ap_enable_now = 4'b0001;
    ap_delay_now  = '{0, 0, 0, 0};
    @(posedge clk);
    ap_latch();
    apz_m_comb_reset(ap_comb, int'(cycle));
    ap_restart_last = cycle;
    ap_watch = 1'b1;
    ap_drive_on = 1'b1;
    u_dut.u_ext_check.idle_apertures = '0;
    ap_base = int'(rng_next(rng ^ 32'hA9E7_0001) & NUMBER_MASK);
    void'($value$plusargs("ap_base=%d", ap_base));
    $display("aperture timeline numbered from %0d", ap_base);
    setup_ring(8);
    fork
      ring_consumer();
      ap_pace();
    join_none
    start_consumer();
    ap_pace_on = 1'b1;
  endtask

  task automatic ap_configure(input logic [3:0] enable, input bit with_delays = 1'b1);
    if (with_delays) begin
      for (int a = 0; a < N_APERTURE; a++) reg_write(REG_AP_DELAY0 + 12'(4 * a), ap_path_delay[a]);
    end
    reg_write(REG_AP_CTRL, 32'(enable));
  endtask

  task automatic ap_push_job(input ap_job_t job);
    reg_write(REG_JOB_CFG, {job.base.id, 11'd0, 5'(job.base.limit), 2'd0, 1'(job.base.early),
                            1'(job.base.rate), 2'd0, 2'(job.base.mode)});
    for (int a = 0; a < N_APERTURE; a++)
      reg_write((a == 0) ? REG_JOB_LLR : REG_JOB_LLR_AP1 + 12'(4 * (a - 1)), {
                4'd0, 12'(job.erase[a]), 8'd0, 8'(job.scale[a])});
    reg_write(REG_JOB_COUNT, job.base.count);
    reg_write(REG_JOB_CMD, CMD_PUSH);
  endtask

  function automatic ap_job_t ap_make_job(input logic [7:0] id, input int ks[N_APERTURE_MAX],
                                          input int kb, input int mode = MODE_M16,
                                          input int rate = RATE_12, input int limit = 8);
    ap_job_t job;
    for (int a = 0; a < N_APERTURE_MAX; a++) begin
      real scale;
      scale = 8.0 * $ln(1.0 + 1000.0 * real'(ks[a]) / real'(kb));
      job.scale[a] = (scale > 255.0) ? 255 : int'(scale);
      job.erase[a] = apz_m_nominal_erase(ks[a]);
    end
    job.base = make_job(id, limit, 1, job.scale[0], job.erase[0], 0, mode, rate);
    return job;
  endfunction

  // lets the stream run to its end and every accepted codeword to its record
  task automatic ap_finish_stream(input longint unsigned timeout);
    longint unsigned start;
    int unsigned     count;
    start = cycle;
    while (cycle - start < timeout) begin
      bit fed;
      fed = 1'b1;
      for (int a = 0; a < N_APERTURE; a++) fed &= ap_fed(a) || u_ap_source.stopped[a];
      if (fed && u_ap_source.pending_all() == 0) break;
      for (int a = 0; a < N_APERTURE; a++)
        if (u_ap_source.stopped[a] && ap_fed(a)) u_ap_source.clear(a);
      wait_cycles(50);
    end
    check(cycle - start < timeout, "aperture streams not taken in time");
    wait_cycles(200);
    drain_records(timeout, count);
    consumer_stop();
    ap_pace_on = 1'b0;
    ap_run_model();
  endtask

  // expected results of a placed frame, from the combined beats of the model's combiner
  function automatic int ap_find_output(input int number, input int from);
    for (int i = from; i < apz_m_comb_outputs(ap_comb); i++)
      if (apz_m_comb_out_number(ap_comb, i) == number) return i;
    return -1;
  endfunction

  function automatic void ap_expect(input ap_frame frame, inout int from);
    int first;
    int id;
    int h;
    int beats;
    frame.found = 1'b0;
    beats = frame.shape.codeword_beats;
    first = ap_find_output((ap_base + frame.start + frame.shape.marker_beats) & NUMBER_MASK, from);
    if (first < 0 || first + beats > apz_m_comb_outputs(ap_comb)) return;
    for (int k = 0; k < beats; k++) begin
      if (apz_m_comb_out_number(ap_comb, first + k) !=
          ((ap_base + frame.start + frame.shape.marker_beats + k) & NUMBER_MASK))
        return;
    end
    id = apz_m_capture_new();
    frame.absent = '0;
    for (int k = 0; k < beats; k++) begin
      for (int a = 0; a < N_APERTURE; a++)
        apz_m_capture_beat_ap(id, a, apz_m_comb_out_data(ap_comb, first + k, a),
                              apz_m_comb_out_erased(ap_comb, first + k, a));
      frame.absent |= 4'(apz_m_comb_out_absent(ap_comb, first + k));
    end
    h = apz_m_capture_decoder_ap(id, frame.mode + 4, frame.rate, NZ_MAX, LLR_W, SM_W, N_OUTER,
                                 WIN_LEN, frame.job.scale[0], frame.job.erase[0],
                                 frame.job.scale[1], frame.job.erase[1], frame.job.scale[2],
                                 frame.job.erase[2], frame.job.scale[3], frame.job.erase[3]);
    apz_m_capture_free(id);
    check(h >= 0, "model: combined beats of a placed frame make no codeword");
    if (h < 0) return;
    frame.iters = apz_m_decode(h, frame.job.base.limit, frame.job.base.early);
    frame.crc = apz_m_crc_ok(h, 2 * frame.iters) != 0;
    frame.ovf = apz_m_cs_ovf_count(h);
    frame.decided = new[frame.shape.data_bytes];
    foreach (frame.decided[i]) begin
      for (int b = 0; b < 8; b++)
        frame.decided[i][7-b] = 1'(apz_m_dec_bit(h, 2 * frame.iters, 8 * i + b));
    end
    apz_m_free(h);
    frame.found = 1'b1;
    from = first + beats;
  endfunction

  // the combined beats of a frame's codeword against the streams as the model drew them
  function automatic int ap_beats_differing(input ap_frame frame);
    int first;
    int wrong;
    first = ap_find_output((ap_base + frame.start + frame.shape.marker_beats) & NUMBER_MASK, 0);
    if (first < 0) return -1;
    wrong = 0;
    for (int k = 0; k < frame.shape.codeword_beats; k++) begin
      for (int a = 0; a < N_APERTURE; a++) begin
        logic [63:0] data;
        logic [15:0] erased;
        data   = apz_m_comb_out_data(ap_comb, first + k, a);
        erased = 16'(apz_m_comb_out_erased(ap_comb, first + k, a));
        for (int lane = 0; lane < LANES; lane++) begin
          int beat;
          beat = frame.shape.marker_beats + k;
          if (get_lane(data, lane) != (apz_m_rx_count_ap(frame.h, a, beat, lane) > 15 ? 15 :
              apz_m_rx_count_ap(frame.h, a, beat, lane)) ||
              erased[lane] != 1'(apz_m_rx_erased_ap(frame.h, a, beat, lane))) begin
            wrong++;
          end
        end
      end
    end
    return wrong;
  endfunction

  // the model's own decode of a frame from its drawn streams, with the apertures of mask alone
  function automatic bit ap_model_good(input ap_frame frame, input int mask);
    int iters;
    bit good;
    apz_m_ap_enable(frame.h, mask);
    for (int a = 0; a < N_APERTURE_MAX; a++)
      apz_m_set_job_ap(frame.h, a, frame.job.scale[a], frame.job.erase[a]);
    apz_m_dec_init_ap(frame.h);
    iters = apz_m_decode(frame.h, frame.job.base.limit, frame.job.base.early);
    good = apz_m_crc_ok(frame.h, 2 * iters) != 0 && apz_m_cs_ovf_count(frame.h) == 0;
    apz_m_ap_enable(frame.h, AP_ALL);
    return good;
  endfunction

  function automatic void ap_expected_status(input ap_frame frame, input int unsigned seq,
                                             ref logic [7:0] status[STATUS_BYTES]);
    logic [31:0] flags;
    bit          good;
    good = frame.crc && frame.ovf == 0;
    flags = 32'(good) << F_GOOD | 32'(frame.crc) << F_CRC_OK | 32'(frame.ovf != 0) << F_OVERFLOW |
        32'(1) << F_HAS_DATA;
    status = '{default: 8'h00};
    {status[1], status[0]} = 16'(seq);
    status[2] = frame.job.base.id;
    status[3] = 8'(frame.job.base.mode | frame.job.base.rate << 4 | frame.job.base.early << 5);
    status[4] = 8'(frame.iters);
    status[5] = 8'(frame.job.base.limit);
    {status[7], status[6]} = 16'(frame.ovf);
    {status[11], status[10], status[9], status[8]} = flags;
    {status[13], status[12]} = 16'(frame_bytes(frame.rate));
    {status[15], status[14]} = 16'(frame.job.erase[0]);
    status[16] = 8'(frame.job.scale[0]);
    status[17] = 8'(frame.absent);
  endfunction

  // records in ring order against the frames in timeline order: a decoded record matches the
  // next frame whose model decisions it carries, and every required frame gets one
  function automatic void ap_check_records(output int unsigned sync_lost, output int unsigned good);
    top_record list[$];
    int        next;
    int        decoded;
    absent_allowed = 1'b1;
    final_records(list);
    sync_lost = 0;
    good = 0;
    next = 0;
    decoded = 0;
    foreach (list[i]) begin
      logic [7:0] status[STATUS_BYTES];
      int         f;
      string      what;
      what = $sformatf("seq %0d", list[i].seq());
      check_invariants(list[i]);
      check_eq(list[i].seq(), 16'(i), $sformatf("record %0d: SEQ", i));
      if (list[i].flag(F_LOST_RESET)) continue;
      if (!list[i].flag(F_HAS_DATA)) begin
        check(list[i].flag(7), $sformatf("%s: record without data and without SYNC_LOST", what));
        sync_lost++;
        continue;
      end
      f = -1;
      for (int g = next; g < ap_frames.size(); g++) begin
        if (ap_frames[g].found && bytes_differing(list[i].data, ap_frames[g].decided) == 0) begin
          f = g;
          break;
        end
      end
      if (f < 0) begin
        fail($sformatf("%s: frame bytes match the model's decisions of no later frame placed", what));
        continue;
      end
      for (int g = next; g < f; g++)
        check(!ap_frames[g].required, $sformatf("frame %0d: required but without a record", g));
      ap_frames[f].matched_seq = int'(list[i].seq());
      ap_expected_status(ap_frames[f], list[i].seq(), status);
      compare_status(list[i], status, $sformatf("%s (frame %0d)", what, f));
      if (list[i].flag(F_GOOD)) good++;
      decoded++;
      next = f + 1;
    end
    for (int g = next; g < ap_frames.size(); g++)
      check(!ap_frames[g].required, $sformatf("frame %0d: required but without a record", g));
    $display("%0d records, %0d decoded against the model, %0d good, %0d with SYNC_LOST",
             list.size(), decoded, good, sync_lost);
  endfunction

  function automatic void ap_expect_all();
    int from;
    from = 0;
    foreach (ap_frames[f]) begin
      ap_expect(ap_frames[f], from);
      if (ap_frames[f].required)
        check(ap_frames[f].found, $sformatf(
              "model: frame %0d is not whole in the combined beats", f));
    end
  endfunction

  // counters, AP_STATUS and IRQ_STATUS.AP_ABSENT against the model's combiner at the end
  task automatic ap_check_counters(input bit irq_expected_known = 1'b1);
    logic [31:0] data;
    longint      runs;
    int          last;
    runs = 0;
    for (int a = 0; a < N_APERTURE; a++) begin
      reg_read(REG_AP_ABSENT_CNT0 + 12'(4 * a), data);
      check_eq(data, apz_m_comb_absent(ap_comb, a), $sformatf("AP_ABSENT_CNT%0d", a));
      reg_read(REG_AP_LATE_CNT0 + 12'(4 * a), data);
      check_eq(data, apz_m_comb_late(ap_comb, a), $sformatf("AP_LATE_CNT%0d", a));
      runs += apz_m_comb_absent_runs(ap_comb, a);
      $display("aperture %0d: %0d absent, %0d late, %0d absent runs", a,
               apz_m_comb_absent(ap_comb, a), apz_m_comb_late(ap_comb, a),
               apz_m_comb_absent_runs(ap_comb, a));
    end
    if (irq_expected_known)
      reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_AP_ABSENT), 32'(runs != 0) << IRQ_AP_ABSENT,
                "IRQ_STATUS.AP_ABSENT against the model's absent runs");
    last = apz_m_comb_outputs(ap_comb) - 1;
    if (last >= 0 && longint'(apz_m_comb_out_cycle(ap_comb, last)) > ap_restart_last)
      reg_check(REG_AP_STATUS, 32'hFFFF_FFFF, 32'(apz_m_comb_out_absent(ap_comb, last)),
                "AP_STATUS against the last combined beat");
    for (int k = 0; k < apz_m_comb_cases(); k++)
      if (apz_m_comb_case(ap_comb, k) != 0)
        $display("combiner case %s: %0d", apz_m_comb_case_name(k), apz_m_comb_case(ap_comb, k));
  endtask

  function automatic void ap_free();
    foreach (ap_frames[f]) apz_m_free(ap_frames[f].h);
    ap_frames.delete();
  endfunction

  // per-aperture signals and delays used by several tests
  function automatic void ap_default_delays();
    int delays[N_APERTURE_MAX] = '{0, 37, 203, 96};
    for (int a = 0; a < N_APERTURE_MAX; a++) ap_path_delay[a] = (a < N_APERTURE) ? delays[a] : 0;
  endfunction

  function automatic void ap_gaps(input int unsigned base_percent);
    for (int a = 0; a < N_APERTURE; a++) u_ap_source.gap_percent[a] = base_percent + 7 * a;
    u_ap_source.lead_limit = AP_LEAD;
  endfunction

  // four apertures of unequal signal and delays, each with its own gaps and start
  task automatic test_ap_skew();
    localparam int FRAMES = 4;
    int          ks[N_APERTURE_MAX] = '{1000, 700, 450, 300};
    ap_job_t     job;
    int unsigned sync_lost;
    int unsigned good;
    ap_begin(1_500_000);
    ap_default_delays();
    job = ap_make_job(8'h51, ks, AP_KB);
    ap_silence(80);
    for (int f = 0; f < FRAMES; f++) begin
      ap_frame frame;
      frame = ap_new_frame(seed * 100 + f, ks, AP_KB);
      ap_place(frame, job);
      check(ap_model_good(frame, AP_ALL), $sformatf("input: frame %0d not good combined", f));
    end
    ap_set_sync(MODE_M16, N_APERTURE);
    ap_configure(4'(AP_ALL));
    ap_push_job(job);
    reg_write(REG_CTRL, CTRL_ENABLE);

    // arrival skew at the start: every aperture waits its own number of cycles
    ap_gaps(10);
    for (int a = 0; a < N_APERTURE; a++) begin
      ap_rewind(a, 0);
      u_ap_source.stopped[a] = 1'b1;
    end
    ap_feed_on = 1'b1;
    for (int a = N_APERTURE - 1; a >= 0; a--) begin
      u_ap_source.stopped[a] = 1'b0;
      wait_cycles(2 + 2 * a);
    end
    ap_finish_stream(600_000);

    ap_expect_all();
    foreach (ap_frames[f]) begin
      check_eq(ap_beats_differing(ap_frames[f]), 0, $sformatf(
               "frame %0d: combined lanes differing from the streams sent", f));
      check_eq(ap_frames[f].absent, 0, $sformatf("frame %0d: absent apertures in the model", f));
    end
    ap_check_records(sync_lost, good);
    check_eq(good, FRAMES, "good records");
    check_eq(sync_lost, 0, "records with SYNC_LOST");
    ap_check_counters();
    for (int a = 0; a < N_APERTURE; a++)
      check_eq(apz_m_comb_late(ap_comb, a), 0, $sformatf("input: aperture %0d late beats", a));
    ap_free();
  endtask

  // codewords that fail on every aperture alone and pass combined
  task automatic test_ap_gain();
    localparam int FRAMES = 3;
    int          ks[N_APERTURE_MAX] = '{600, 550, 500, 450};
    ap_job_t     job;
    int unsigned sync_lost;
    int unsigned good;
    ap_begin(1_500_000);
    ap_default_delays();
    job = ap_make_job(8'h52, ks, AP_KB);
    ap_silence(70);
    for (int f = 0; f < FRAMES; f++) begin
      ap_frame frame;
      frame = ap_new_frame(seed * 100 + 40 + f, ks, AP_KB);
      ap_place(frame, job);
      for (int a = 0; a < N_APERTURE; a++)
        check(!ap_model_good(frame, 1 << a), $sformatf(
              "input: frame %0d good on aperture %0d alone", f, a));
      check(ap_model_good(frame, AP_ALL), $sformatf("input: frame %0d not good combined", f));
    end
    ap_set_sync(MODE_M16, N_APERTURE);
    ap_configure(4'(AP_ALL));
    ap_push_job(job);
    reg_write(REG_CTRL, CTRL_ENABLE);
    ap_gaps(15);
    for (int a = 0; a < N_APERTURE; a++) ap_rewind(a, 0);
    ap_feed_on = 1'b1;
    ap_finish_stream(600_000);

    ap_expect_all();
    foreach (ap_frames[f])
      check_eq(ap_beats_differing(ap_frames[f]), 0, $sformatf(
               "frame %0d: combined lanes differing from the streams sent", f));
    ap_check_records(sync_lost, good);
    check_eq(good, FRAMES, "good records, each failing on every aperture alone");
    ap_check_counters();
    ap_free();
  endtask

  // apertures valid on alternate cycles, one enabled aperture silent from the restart, its
  // return, and another stopped in mid-codeword and back
  task automatic test_ap_silent();
    localparam int FRAMES = 6;
    int          ks[N_APERTURE_MAX] = '{900, 900, 700, 700};
    ap_job_t     job;
    int unsigned sync_lost;
    int unsigned good;
    int          quiet;
    int          stopped_one;
    logic [31:0] data;
    ap_begin(2_000_000);
    ap_default_delays();
    quiet = N_APERTURE - 1;
    stopped_one = (N_APERTURE > 2) ? 1 : 0;
    job = ap_make_job(8'h53, ks, AP_KB);
    ap_silence(70);
    for (int f = 0; f < FRAMES; f++) ap_place(ap_new_frame(seed * 100 + 60 + f, ks, AP_KB), job);
    ap_set_sync(MODE_M16, N_APERTURE);
    ap_configure(4'(AP_ALL));
    ap_push_job(job);
    reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_AP_ABSENT));
    reg_write(REG_CTRL, CTRL_ENABLE);

    // apertures 0 and 1 on alternate cycles, the last one silent
    u_ap_source.lead_limit = AP_LEAD;
    u_ap_source.period[0] = 2;
    u_ap_source.phase[0] = 0;
    u_ap_source.period[1] = 2;
    u_ap_source.phase[1] = 1;
    for (int a = 0; a < N_APERTURE; a++) ap_rewind(a, 0);
    u_ap_source.stopped[quiet] = 1'b1;
    ap_feed_on = 1'b1;

    // the absent run raises the interrupt, and AP_STATUS shows the silent aperture
    for (int t = 0; t < 100 && !irq; t++) wait_cycles(10);
    check(irq, "o_irq not raised after an absent run");
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_AP_ABSENT), 32'(1 << IRQ_AP_ABSENT),
              "IRQ_STATUS.AP_ABSENT after an absent run");
    reg_check(REG_AP_STATUS, 32'hFFFF_FFFF, 32'(1 << quiet), "AP_STATUS with one aperture silent");
    reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_AP_ABSENT));
    wait_cycles(4);
    check(!irq, "o_irq still high after AP_ABSENT was cleared");

    // the silent aperture returns within the second frame
    wait_cycles(frame_beats(MODE_M16) * 2);
    ap_resume(quiet, 0);
    wait_cycles(400);
    reg_check(REG_AP_STATUS, 32'hFFFF_FFFF, 0, "AP_STATUS after the silent aperture returned");

    // one aperture stops in mid-codeword and comes back within the run that sets the interrupt
    wait_cycles(frame_beats(MODE_M16));
    u_ap_source.stopped[stopped_one] = 1'b1;
    wait_cycles(300);
    reg_read(REG_AP_STATUS, data);
    check_eq(data, 32'(1 << stopped_one), "AP_STATUS with one aperture stopped");
    ap_resume(stopped_one, (stopped_one == 0) ? 1 : 0);
    u_ap_source.period[0] = 0;
    u_ap_source.period[1] = 0;
    ap_finish_stream(900_000);

    ap_expect_all();
    ap_check_records(sync_lost, good);
    check(ap_frames[0].absent == 4'(1 << quiet), "model: first frame without its silent aperture");
    check(apz_m_comb_absent_runs(ap_comb, quiet) >= 1, "model: no absent run of the silent aperture");
    check(apz_m_comb_absent_runs(ap_comb, stopped_one) >= 1, "model: no absent run of the stopped aperture");
    ap_check_counters();
    reg_write(REG_IRQ_ENABLE, 0);
    ap_free();
  endtask

  function automatic longint ap_total_runs();
    longint runs;
    runs = 0;
    for (int a = 0; a < N_APERTURE; a++) runs += apz_m_comb_absent_runs(ap_comb, a);
    return runs;
  endfunction

  // IRQ_STATUS.AP_ABSENT is set exactly when the model has raised an absent run since the last
  // clear, and o_irq follows it with only AP_ABSENT enabled. A late beat has no interrupt bit.
  // The read must lie clear of absent runs, which the second model run confirms.
  task automatic ap_check_absent_irq(inout longint runs_seen, input string what);
    logic   [31:0] data;
    longint        runs;
    ap_run_model();
    runs = ap_total_runs();
    reg_read(REG_IRQ_STATUS, data);
    $display("%s: IRQ_STATUS 0x%08h, %0d absent runs in the model, %0d at the last clear", what,
             data, runs, runs_seen);
    check_eq(data[IRQ_AP_ABSENT], runs != runs_seen, $sformatf(
             "%s: IRQ_STATUS.AP_ABSENT against the model's absent runs since the last clear",
             what));
    check_eq(irq, data[IRQ_AP_ABSENT], $sformatf("%s: o_irq against IRQ_STATUS.AP_ABSENT", what));
    if (data[IRQ_AP_ABSENT]) begin
      reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_AP_ABSENT));
      wait_cycles(2);
      reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_AP_ABSENT), 0, $sformatf(
                "%s: IRQ_STATUS.AP_ABSENT after its clear", what));
      check(!irq, $sformatf("%s: o_irq high after AP_ABSENT was cleared", what));
    end
    ap_run_model();
    check_eq(ap_total_runs(), runs, $sformatf("%s: absent run in the model during the check",
                                              what));
    runs_seen = runs;
  endtask

  // numbers that jump forward and back on one aperture, and the timeline across the wrap
  task automatic test_ap_jump();
    localparam int FRAMES = 5;
    int          ks[N_APERTURE_MAX] = '{900, 800, 700, 600};
    ap_job_t     job;
    int unsigned sync_lost;
    int unsigned good;
    int          jumper;
    int          period;
    int          points[5];
    bit          late_only[5] = '{1'b0, 1'b0, 1'b1, 1'b1, 1'b0};
    longint      runs_seen;
    longint      late_seen;
    ap_begin(2_000_000);
    ap_default_delays();
    // the wrap falls inside the second frame
    ap_base = (65536 - 70 - frame_beats(MODE_M16) - 1000) & NUMBER_MASK;
    $display("aperture timeline renumbered from %0d", ap_base);
    jumper = N_APERTURE - 1;
    job = ap_make_job(8'h54, ks, AP_KB);
    ap_silence(70);
    for (int f = 0; f < FRAMES; f++) ap_place(ap_new_frame(seed * 100 + 80 + f, ks, AP_KB), job);

    // in the second frame a forward jump, lost beats, then a jump back onto numbers already sent;
    // in the fourth a jump back of 40 and a forward jump of 20 on another aperture
    ap_jump_at[jumper].push_back(70 + frame_beats(MODE_M16) + 500);
    ap_jump_by[jumper].push_back(50);
    ap_jump_at[jumper].push_back(70 + frame_beats(MODE_M16) + 900);
    ap_jump_by[jumper].push_back(-20);
    ap_jump_at[jumper].push_back(70 + 3 * frame_beats(MODE_M16) + 300);
    ap_jump_by[jumper].push_back(-40);
    ap_jump_at[0].push_back(70 + 3 * frame_beats(MODE_M16) + 1700);
    ap_jump_by[0].push_back(20);

    // interrupt checks at points clear of the jumps: before the first, after the forward jump,
    // after each jump back, after the short jump forward
    period = frame_beats(MODE_M16);
    points = '{70 + period + 400, 70 + period + 800, 70 + period + 1300, 70 + 3 * period + 1000,
               70 + 3 * period + 2100};

    ap_set_sync(MODE_M16, N_APERTURE);
    ap_configure(4'(AP_ALL));
    ap_push_job(job);
    reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_AP_ABSENT));
    reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_AP_ABSENT));
    reg_write(REG_CTRL, CTRL_ENABLE);
    ap_gaps(10);
    for (int a = 0; a < N_APERTURE; a++) ap_rewind(a, 0);
    ap_feed_on = 1'b1;
    runs_seen = 0;
    late_seen = 0;
    foreach (points[p]) begin
      longint late;
      while (ap_cursor[0] < points[p]) @(posedge clk);
      ap_check_absent_irq(runs_seen, $sformatf("timeline beat %0d", points[p]));
      late = 0;
      for (int a = 0; a < N_APERTURE; a++) late += apz_m_comb_late(ap_comb, a);
      if (late_only[p])
        check(late > late_seen, $sformatf("model: no late beat before timeline beat %0d",
                                          points[p]));
      late_seen = late;
    end
    ap_finish_stream(900_000);
    ap_check_absent_irq(runs_seen, "end of the stream");
    reg_write(REG_IRQ_ENABLE, 0);

    ap_expect_all();
    ap_check_records(sync_lost, good);
    check(apz_m_comb_late(ap_comb, jumper) != 0, "model: no late beat after the jumps back");
    check(apz_m_comb_absent(ap_comb, jumper) != 0, "model: no absent beat after the jump forward");
    check(apz_m_comb_absent_runs(ap_comb, jumper) != 0,
          "model: no absent run after the jump forward");
    check(apz_m_comb_case(ap_comb, COMB_WRAP) != 0, "model: numbers never wrapped");

    ap_check_counters(1'b0);
    ap_free();
  endtask

  // an erasure burst on one aperture and one on every aperture
  task automatic test_ap_burst();
    localparam int FRAMES = 4;
    int          ks[N_APERTURE_MAX] = '{900, 800, 700, 600};
    ap_job_t     job;
    int unsigned sync_lost;
    int unsigned good;
    int          first;
    ap_begin(1_500_000);
    ap_default_delays();
    job = ap_make_job(8'h55, ks, AP_KB);
    ap_silence(70);
    for (int f = 0; f < FRAMES; f++) ap_place(ap_new_frame(seed * 100 + 100 + f, ks, AP_KB), job);

    // one aperture in the first codeword, every aperture in the third, each 1,203 slots
    first = 16 * (ap_frames[0].start + ap_frames[0].shape.marker_beats + 700) + 5;
    ap_erase(1, first, first + 1202);
    first = 16 * (ap_frames[2].start + ap_frames[2].shape.marker_beats + 1900) + 11;
    for (int a = 0; a < N_APERTURE; a++) ap_erase(a, first, first + 1202);

    ap_set_sync(MODE_M16, N_APERTURE);
    ap_configure(4'(AP_ALL));
    ap_push_job(job);
    reg_write(REG_CTRL, CTRL_ENABLE);
    ap_gaps(10);
    for (int a = 0; a < N_APERTURE; a++) ap_rewind(a, 0);
    ap_feed_on = 1'b1;
    ap_finish_stream(700_000);

    ap_expect_all();
    ap_check_records(sync_lost, good);
    foreach (ap_frames[f]) check_eq(ap_frames[f].absent, 0, $sformatf("frame %0d: ABSENT", f));
    ap_check_counters();
    ap_free();
  endtask

  // codeword symbols in which some aperture has two or more separate runs of erased slots, from
  // the streams as drawn (M = 16, a symbol a beat)
  function automatic int ap_split_symbols(input ap_frame frame);
    int symbols;
    symbols = 0;
    for (int k = 0; k < frame.shape.codeword_beats; k++) begin
      bit split;
      split = 1'b0;
      for (int a = 0; a < N_APERTURE; a++) begin
        int runs;
        bit previous;
        runs = 0;
        previous = 1'b0;
        for (int lane = 0; lane < LANES; lane++) begin
          bit erased;
          erased = apz_m_rx_erased_ap(frame.h, a, frame.shape.marker_beats + k, lane) != 0;
          if (erased && !previous) runs++;
          previous = erased;
        end
        if (runs >= 2) split = 1'b1;
      end
      if (split) symbols++;
    end
    return symbols;
  endfunction

  // dead time after every detection, longer in every frame
  task automatic test_ap_deadtime();
    localparam int FRAMES = 4;
    int          ks[N_APERTURE_MAX] = '{1000, 800, 700, 600};
    int          dead[4] = '{3, 7, 12, 20};
    ap_job_t     job;
    int unsigned sync_lost;
    int unsigned good;
    ap_begin(1_500_000);
    ap_default_delays();
    job = ap_make_job(8'h56, ks, AP_KB);
    ap_silence(70);
    for (int f = 0; f < FRAMES; f++)
      ap_place(ap_new_frame(seed * 100 + 120 + f, ks, AP_KB, dead[f]), job);
    ap_set_sync(MODE_M16, N_APERTURE);
    ap_configure(4'(AP_ALL));
    ap_push_job(job);
    reg_write(REG_CTRL, CTRL_ENABLE);
    ap_gaps(10);
    for (int a = 0; a < N_APERTURE; a++) ap_rewind(a, 0);
    ap_feed_on = 1'b1;
    ap_finish_stream(700_000);

    ap_expect_all();
    foreach (ap_frames[f]) begin
      int split;
      check_eq(ap_beats_differing(ap_frames[f]), 0, $sformatf(
               "frame %0d: combined lanes differing from the streams sent", f));
      split = ap_split_symbols(ap_frames[f]);
      $display("frame %0d, dead time %0d slots: %0d symbols with two runs of erasures in one aperture",
               f, dead[f], split);
      check(split != 0, $sformatf("input: frame %0d has no symbol with two runs of erasures", f));
    end
    ap_check_records(sync_lost, good);
    check(good != 0, "no good codeword with dead time");
    ap_check_counters();
    ap_free();
  endtask

  // jobs of other scales and erasure metrics back to back at two orders, one aperture stopped
  // in mid-codeword
  task automatic test_ap_jobs();
    int          ks_a[N_APERTURE_MAX] = '{900, 800, 700, 600};
    int          ks_b[N_APERTURE_MAX] = '{500, 1200, 300, 900};
    ap_job_t     job_a;
    ap_job_t     job_b;
    int unsigned sync_lost;
    int unsigned good;
    ap_begin(2_500_000);
    ap_default_delays();
    job_a = ap_make_job(8'h57, ks_a, AP_KB, MODE_M16, RATE_12);
    job_b = ap_make_job(8'h58, ks_b, AP_KB, MODE_M32, RATE_23);
    job_a.base.count = 3;
    job_b.base.count = 3;
    ap_silence(70);
    for (int f = 0; f < 3; f++) ap_place(ap_new_frame(seed * 100 + 140 + f, ks_a, AP_KB), job_a);
    for (int f = 0; f < 4; f++)
      ap_place(ap_new_frame(seed * 100 + 150 + f, ks_b, AP_KB, 0, MODE_M32, RATE_23), job_b);
    ap_frames[6].required = 1'b0;

    ap_set_sync(MODE_M16, N_APERTURE);
    ap_set_sync(MODE_M32, N_APERTURE);
    ap_configure(4'(AP_ALL));
    ap_push_job(job_a);
    ap_push_job(job_b);
    reg_write(REG_CTRL, CTRL_ENABLE);
    ap_gaps(10);
    for (int a = 0; a < N_APERTURE; a++) ap_rewind(a, 0);
    ap_feed_on = 1'b1;

    // the last aperture stops for 100 beats inside the second codeword of the second job
    while (ap_cursor[0] < ap_frames[4].start + 2000) @(posedge clk);
    u_ap_source.stopped[N_APERTURE-1] = 1'b1;
    while (ap_cursor[0] < ap_frames[4].start + 2100) @(posedge clk);
    ap_resume(N_APERTURE - 1, 0);
    ap_finish_stream(1_200_000);

    ap_expect_all();
    ap_check_records(sync_lost, good);
    check(ap_frames[4].absent != 0, "model: stop left no absent beat in its codeword");
    ap_check_counters();
    ap_free();
  endtask

  // lock regain after a restart, in combined beats from the first beat of the first complete
  // marker of the new configuration to the rise of o_irq for IRQ_STATUS.LOCK, at most two frame
  // periods (performance analysis, Lock time); rises is the count of rises before the restart
  task automatic ap_lock_after(input longint unsigned restart, input int unsigned rises,
                               input string what);
    longint unsigned start;
    int              period;
    int              index;
    int              marker;
    int              reached;
    int              beats;
    period = frame_beats(MODE_M16);
    start  = cycle;
    while (irq_rises == rises && cycle - start < 80_000) wait_cycles(10);
    check(irq_rises != rises, $sformatf("%s: no rise of o_irq for LOCK", what));
    if (irq_rises == rises) return;
    ap_run_model();

    // first combined beat of the new configuration, then the first marker that starts on or
    // after it
    index = 0;
    while (index < apz_m_comb_outputs(ap_comb) &&
           longint'(apz_m_comb_out_cycle(ap_comb, index)) <= restart + COMBINE_LAT)
      index++;
    marker = -1;
    if (index < apz_m_comb_outputs(ap_comb)) begin
      int position;
      position = ap_unwrap(apz_m_comb_out_number(ap_comb, index) - ap_base,
                           ap_cursor[0] + AP_SKEW_BEATS);
      foreach (ap_frames[f]) begin
        if (ap_frames[f].start >= position) begin
          marker = ap_find_output((ap_base + ap_frames[f].start) & NUMBER_MASK, index);
          break;
        end
      end
    end
    check(marker >= 0, $sformatf("%s: no complete marker after the restart", what));
    if (marker < 0) return;

    // beats that reached the ingest up to the rise, from the marker's first beat on
    reached = marker;
    while (reached < apz_m_comb_outputs(ap_comb) &&
           longint'(apz_m_comb_out_cycle(ap_comb, reached)) <= irq_rise_cycle)
      reached++;
    beats = reached - marker;
    $display("%s: lock %0d beats (%0.3f frame periods) from the first complete marker, margin %0d beats (%0.3f) to the bound of %0d",
             what, beats, real'(beats) / period, 2 * period - beats,
             real'(2 * period - beats) / period, 2 * period);
    check(beats > 0 && beats <= 2 * period, $sformatf(
          "%s: lock %0d beats from the first complete marker, outside 1 to %0d", what, beats,
          2 * period));
  endtask

  // clears IRQ_STATUS.LOCK ahead of a restart and returns the count of o_irq rises
  task automatic ap_arm_lock(output int unsigned rises);
    reg_write(REG_IRQ_STATUS, 32'(1 << IRQ_LOCK));
    wait_cycles(2);
    check(!irq, "o_irq high after IRQ_STATUS.LOCK was cleared");
    rises = irq_rises;
  endtask

  // MARKER_BEAT against the placed markers. With aperture a alone and a delay below 16 slots
  // a marker placed at timeline beat m starts on combined number base + m - (delay of a) div 16.
  task automatic ap_check_marker_beat(input int a, output int number);
    logic [31:0] data;
    int          position;
    int          marker;
    reg_read(REG_MARKER_BEAT, data);
    number = int'(data[15:0]);
    position = ap_cursor[0] - int'(u_ap_source.pending(0));
    check(data[MARKER_VALID_BIT], $sformatf("aperture %0d alone: MARKER_BEAT.VALID", a));
    marker = ap_unwrap(int'(data[15:0]) + floor_div16(ap_path_delay[a]) - ap_base, position);
    check(marker <= position && (marker - ap_frames[0].start) % frame_beats(MODE_M16) == 0 &&
          position - marker < 2 * frame_beats(MODE_M16), $sformatf(
          "aperture %0d alone: MARKER_BEAT %0d is no recent marker start", a, data[15:0]));
  endtask

  // AP_CTRL writes and a soft reset in mid-traffic with an access in the first cycle after
  // each, then alignment from MARKER_BEAT with each aperture alone
  task automatic test_ap_restart();
    localparam int FRAMES = 12;
    int              ks[N_APERTURE_MAX] = '{1000, 800, 700, 600};
    ap_job_t         job;
    int unsigned     sync_lost;
    int unsigned     good;
    longint unsigned restart;
    logic     [31:0] data;
    logic            slverr;
    int              number[N_APERTURE_MAX];
    longint unsigned taken_at_read[N_APERTURE_MAX];
    int              shift[N_APERTURE_MAX];
    int              offset[N_APERTURE_MAX];
    int              found[N_APERTURE_MAX];
    int              largest;
    int              smallest;
    int unsigned     restarts;
    int unsigned     rises;
    ap_begin(4_000_000);
    ap_default_delays();
    job = ap_make_job(8'h59, ks, AP_KB);
    ap_silence(70);
    for (int f = 0; f < FRAMES; f++) begin
      ap_place(ap_new_frame(seed * 100 + 160 + f, ks, AP_KB), job);
    end
    // the codewords cut by the restart and the soft reset, and the one after the soft reset,
    // which may meet the job pushed again
    ap_frames[1].required = 1'b0;
    ap_frames[4].required = 1'b0;
    ap_frames[5].required = 1'b0;
    ap_set_sync(MODE_M16, N_APERTURE);
    ap_configure(4'(AP_ALL));
    ap_push_job(job);
    reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_LOCK));
    reg_write(REG_CTRL, CTRL_ENABLE);
    ap_gaps(5);
    for (int a = 0; a < N_APERTURE; a++) ap_rewind(a, 0);
    ap_feed_on = 1'b1;

    // an AP_CTRL write in the middle of the second codeword, and an access right behind it
    while (ap_cursor[0] < ap_frames[1].start + 1500) @(posedge clk);
    consumer_stop();
    ap_pace_on = 1'b0;
    ap_arm_lock(rises);
    restarts = ap_restarts;
    fork
      u_apb.write(REG_AP_CTRL, 32'(AP_ALL), 4'hF, slverr);
      begin
        u_apb.read(REG_ID, data, slverr);
        check_eq(data, ID_VALUE, "ID read right behind the AP_CTRL write");
      end
    join
    check_eq(ap_restarts, restarts + 1, "model: AP_CTRL writes seen");
    restart = ap_restart_last;
    wait_cycles(COMBINE_LAT + 2);
    reg_check(REG_MARKER_BEAT, 32'hFFFF_FFFF, 0, "MARKER_BEAT after the restart, before a hit");
    start_consumer();
    ap_pace_on = 1'b1;
    ap_lock_after(restart, rises, "after the AP_CTRL write");

    // a soft reset in the middle of the fifth codeword, an AP_CTRL write as the first access
    // after the datapath reset
    while (ap_cursor[0] < ap_frames[4].start + 2000) @(posedge clk);
    consumer_stop();
    ap_pace_on = 1'b0;
    ap_arm_lock(rises);
    reg_write(REG_CTRL, CTRL_ENABLE | CTRL_SOFT_RESET);

    // the ready bits are sampled mid-cycle; a command queued in the third of the four reset cycles
    // has its setup phase in the last and its access phase in the first cycle after
    do @(negedge clk); while (ap_tready != '0);
    repeat (2) @(negedge clk);
    restarts = ap_restarts;
    fork
      u_apb.write(REG_AP_CTRL, 32'(AP_ALL), 4'hF, slverr);
    join_none
    do @(negedge clk); while (ap_tready == '0);
    check(psel && penable, "soft reset: no APB access phase in the first cycle after the reset");
    apb_idle();
    check(ap_resets >= 1, "model: soft reset not seen");

    // the write may complete at the edge ahead of its restart cycle
    for (int t = 0; t < 2 && ap_restarts == restarts; t++) @(negedge clk);
    check_eq(ap_restarts, restarts + 1, "model: AP_CTRL write after the soft reset seen");
    restart = ap_restart_last;
    reg_wait(REG_CTRL, CTRL_SOFT_RESET, 0, 10_000, "soft reset done");

    // the soft reset ended the head job
    ap_push_job(job);
    start_consumer();
    ap_pace_on = 1'b1;
    ap_lock_after(restart, rises, "after the soft reset");
    ap_finish_stream(1_500_000);
    ap_expect_all();
    foreach (ap_frames[f])
      check(ap_model_good(ap_frames[f], AP_ALL), $sformatf("input: frame %0d not good", f));
    ap_check_records(sync_lost, good);
    check_eq(sync_lost, 1, "records with SYNC_LOST, the codeword filling at the AP_CTRL write");
    ap_check_counters(1'b0);

    // alignment: each aperture alone, a wrong lane shift that must not lock, then its own. The
    // write comes before the new timeline, because the feeder would queue beats of it from the old
    // cursor during the write.
    reg_write(REG_CTRL, 0);
    foreach (ap_frames[f]) apz_m_free(ap_frames[f].h);
    ap_frames.delete();
    ap_length = 0;
    ap_silence(70);
    for (int f = 0; f < 6 * N_APERTURE + 4; f++)
      ap_place(ap_new_frame(seed * 100 + 180 + f, ks, AP_KB), job);
    for (int a = 0; a < N_APERTURE; a++) begin
      ap_rewind(a, 0);
      u_ap_source.gap_percent[a] = 0;
    end
    ap_feed_on = 1'b1;

    // each wait lasts three frame periods of beats taken on the aperture, and a stream that
    // runs out within one fails the step rather than passing it for want of input
    for (int a = 0; a < N_APERTURE; a++) begin
      bit locked;
      shift[a] = ap_path_delay[a] % 16;
      for (int attempt = 0; attempt < 2; attempt++) begin
        int              s;
        longint unsigned taken_start;
        longint unsigned wait_start;
        s = (attempt == 0) ? (shift[a] + 5) % 16 : shift[a];
        for (int b = 0; b < N_APERTURE; b++)
          reg_write(REG_AP_DELAY0 + 12'(4 * b), (b == a) ? s : 0);
        reg_write(REG_AP_CTRL, 32'(1 << a));
        taken_start = u_ap_source.taken[a];
        wait_start = cycle;
        locked = 1'b0;
        while (!locked && u_ap_source.taken[a] - taken_start < 3 * frame_beats(MODE_M16) &&
               cycle - wait_start < 6 * frame_beats(MODE_M16)) begin
          wait_cycles(100);
          reg_read(REG_STATUS, data);
          locked = data[1:0] == SYNC_LOCK;
        end
        check(locked || u_ap_source.taken[a] - taken_start >= 3 * frame_beats(MODE_M16),
              $sformatf("aperture %0d alone, lane shift %0d: %0d beats taken, the stream ended within three frame periods",
                        a, s, u_ap_source.taken[a] - taken_start));
        check_eq(locked, attempt, $sformatf("aperture %0d alone, lane shift %0d: LOCK", a, s));
      end
      ap_check_marker_beat(a, number[a]);
      taken_at_read[a] = u_ap_source.taken[0];
    end

    // offsets unwrapped by the beats between the reads, then reduced modulo the frame period
    for (int a = 0; a < N_APERTURE; a++) begin
      longint elapsed;
      longint d;
      elapsed = longint'(taken_at_read[a]) - longint'(taken_at_read[0]);
      d = longint'((number[a] - number[0]) & NUMBER_MASK);
      while (d + 32768 < elapsed) d += 65536;
      offset[a] = int'(d % frame_beats(MODE_M16));
      if (offset[a] < -frame_beats(MODE_M16) / 2) offset[a] += frame_beats(MODE_M16);
      if (offset[a] >= frame_beats(MODE_M16) / 2) offset[a] -= frame_beats(MODE_M16);
    end
    largest = offset[0];
    smallest = floor_div16(ap_path_delay[0]);
    for (int a = 0; a < N_APERTURE; a++) begin
      if (offset[a] > largest) largest = offset[a];
      if (floor_div16(ap_path_delay[a]) < smallest) smallest = floor_div16(ap_path_delay[a]);
    end
    for (int a = 0; a < N_APERTURE; a++) begin
      found[a] = 16 * (largest - offset[a]) + shift[a];
      check_eq(found[a], ap_path_delay[a] - 16 * smallest, $sformatf(
               "alignment: delay of aperture %0d", a));
    end
    // the delays found, every aperture enabled, decoding again
    ap_arm_lock(rises);
    for (int a = 0; a < N_APERTURE; a++) reg_write(REG_AP_DELAY0 + 12'(4 * a), found[a]);
    reg_write(REG_AP_CTRL, 32'(AP_ALL));
    reg_write(REG_CTRL, CTRL_ENABLE);
    restart = ap_restart_last;
    ap_lock_after(restart, rises, "after the alignment");
    check(!ap_fed(0), "alignment: the stream ended before the lock with the delays found");
    reg_read(REG_AP_STATUS, data);
    check_eq(data, 0, "AP_STATUS with the delays found");
    ap_free();
  endtask

  // continuous input on four apertures of unequal delays at M = 16, rate 1/2 and a fixed 8
  // iterations; the decoder drops the codewords it cannot take
  task automatic test_ap_throughput();
    localparam int FRAMES = 16;
    int              ks[N_APERTURE_MAX] = '{1000, 700, 450, 300};
    ap_job_t         job;
    top_record       list[$];
    int unsigned     sync_lost;
    int unsigned     good;
    longint unsigned input_end;
    int unsigned     steady;
    longint unsigned first_cycle;
    longint unsigned last_cycle;
    logic     [31:0] drops;
    real             per_codeword;
    ap_begin(1_500_000);
    ap_pace_on = 1'b0;
    ap_default_delays();
    job = ap_make_job(8'h5B, ks, AP_KB, MODE_M16, RATE_12, 8);
    job.base.early = 0;
    ap_silence(70);
    for (int f = 0; f < FRAMES; f++) begin
      ap_frame frame;
      frame = ap_new_frame(seed * 100 + 200 + f, ks, AP_KB);
      frame.required = 1'b0;
      ap_place(frame, job);
    end
    ap_set_sync(MODE_M16, N_APERTURE);
    ap_configure(4'(AP_ALL));
    ap_push_job(job);
    reg_write(REG_CTRL, CTRL_ENABLE);
    u_ap_source.lead_limit = AP_LEAD;
    for (int a = 0; a < N_APERTURE; a++) ap_rewind(a, 0);
    ap_feed_on = 1'b1;

    // every aperture offers a beat in every cycle until its stream ends
    forever begin
      bit fed;
      fed = u_ap_source.pending_all() == 0;
      for (int a = 0; a < N_APERTURE; a++) fed &= ap_fed(a);
      if (fed) break;
      @(posedge clk);
    end
    input_end = cycle;
    ap_finish_stream(400_000);

    ap_expect_all();
    foreach (ap_frames[f])
      if (ap_frames[f].found)
        check_eq(ap_beats_differing(ap_frames[f]), 0, $sformatf(
                 "frame %0d: combined lanes differing from the streams sent", f));
    ap_check_records(sync_lost, good);
    check_eq(sync_lost, 0, "records with SYNC_LOST");
    ap_check_counters();
    for (int a = 0; a < N_APERTURE; a++)
      check_eq(apz_m_comb_absent(ap_comb, a), 0, $sformatf("input: aperture %0d absent beats", a));
    final_records(list);
    reg_read(REG_CNT_DROP_CW, drops);
    check_eq(list.size() + drops, FRAMES, "records and dropped codewords against the frames sent");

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
      $display("MEASURED throughput with %0d apertures: %0.0f cycles per codeword over %0d codewords (target %0d)",
               N_APERTURE, per_codeword, steady - 1, CYCLES_PER_CODEWORD_TARGET);
      check(per_codeword <= CYCLES_PER_CODEWORD_TARGET, $sformatf(
            "%0.0f cycles per codeword, above the target", per_codeword));
    end
    ap_free();
  endtask

  // clean input on four apertures after a loss of lock, started at several offsets into a frame.
  // Lock is counted in combined beats from the first beat of the first complete marker of clean
  // input to the rise of o_irq for IRQ_STATUS.LOCK, and from the first clean beat for the record.
  task automatic test_ap_lock_time();
    localparam int OFFSETS = 5;
    localparam int SILENT = LOSS_COUNT + 1;
    int              ks[N_APERTURE_MAX] = '{1000, 800, 700, 600};
    int              offsets[OFFSETS];
    int              clean_beat[OFFSETS];
    int              marker_beat[OFFSETS];
    ap_job_t         job;
    top_record       list[$];
    int              period;
    int              from;
    int              next;
    int              unmatched;
    longint unsigned worst_clean;
    longint unsigned worst_marker;
    ap_begin(3_000_000);
    ap_default_delays();
    period = frame_beats(MODE_M16);
    offsets = '{0, 1, 31, 1906, period - 1};
    job = ap_make_job(8'h5C, ks, AP_KB, MODE_M16, RATE_12, 2);

    // two frames to lock on, then for every offset a silence long enough to lose lock, a frame
    // entered at the offset and two whole frames
    ap_silence(70);
    for (int f = 0; f < 2; f++) ap_place(ap_new_frame(seed * 100 + 220 + f, ks, AP_KB), job);
    for (int o = 0; o < OFFSETS; o++) begin
      ap_frame frame;
      ap_silence(SILENT * period);
      frame = ap_new_frame(seed * 100 + 230 + 3 * o, ks, AP_KB);
      frame.skip = offsets[o];
      frame.required = offsets[o] == 0;
      ap_place(frame, job);
      clean_beat[o] = frame.start + offsets[o];
      marker_beat[o] = frame.start + ((offsets[o] == 0) ? 0 : period);
      for (int f = 1; f < 3; f++)
        ap_place(ap_new_frame(seed * 100 + 230 + 3 * o + f, ks, AP_KB), job);
    end

    ap_set_sync(MODE_M16, N_APERTURE);
    ap_configure(4'(AP_ALL));
    ap_push_job(job);
    reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_LOCK));
    reg_write(REG_CTRL, CTRL_ENABLE);
    ap_gaps(5);
    for (int a = 0; a < N_APERTURE; a++) ap_rewind(a, 0);
    ap_feed_on = 1'b1;

    worst_clean = 0;
    worst_marker = 0;
    from = 0;
    for (int o = 0; o < OFFSETS; o++) begin
      int unsigned     rises;
      longint unsigned start;
      int              clean;
      int              marker;
      int              reached;
      longint          from_clean;
      longint          from_marker;
      string           what;
      what = $sformatf("four apertures, offset %0d", offsets[o]);

      // lock lost in the silence, LOCK cleared before the clean input
      while (ap_cursor[0] < clean_beat[o] - period / 2) @(posedge clk);
      reg_check(REG_STATUS, 32'h3, SYNC_SEARCH, $sformatf("%s: STATUS.SYNC after the silence",
                                                          what));
      ap_arm_lock(rises);
      start = cycle;
      while (irq_rises == rises && cycle - start < 8 * period) @(posedge clk);
      check(irq_rises != rises, $sformatf("%s: no lock on clean input", what));
      if (irq_rises == rises) continue;
      ap_run_model();
      clean = ap_find_output((ap_base + clean_beat[o]) & NUMBER_MASK, from);
      marker = (clean < 0) ? -1 : ap_find_output((ap_base + marker_beat[o]) & NUMBER_MASK, clean);
      check(clean >= 0 && marker >= 0, $sformatf(
            "%s: first clean beat or first complete marker not in the combined beats", what));
      if (clean < 0 || marker < 0) continue;
      reached = clean;
      while (reached < apz_m_comb_outputs(ap_comb) &&
             longint'(apz_m_comb_out_cycle(ap_comb, reached)) <= irq_rise_cycle)
        reached++;
      from = reached;
      from_clean = reached - clean;
      from_marker = reached - marker;
      $display("%s: lock %0d beats (%0.3f frame periods) from the first clean beat, %0d beats (%0.3f) from the first complete marker",
               what, from_clean, real'(from_clean) / period, from_marker,
               real'(from_marker) / period);
      check(from_clean > 0, $sformatf("%s: lock before the clean input", what));
      check(from_marker <= 2 * period, $sformatf(
            "%s: lock %0d beats from the first complete marker of clean input, after the last beat of the second complete frame (%0d)",
            what, from_marker, 2 * period));
      if (from_clean > 0 && longint'(worst_clean) < from_clean) worst_clean = from_clean;
      if (from_marker > 0 && longint'(worst_marker) < from_marker) worst_marker = from_marker;
    end
    ap_finish_stream(600_000);
    reg_write(REG_IRQ_ENABLE, 0);

    // every frame of clean input whose marker is whole decodes as the model does; other records
    // come from the silence in FLYWHEEL. A frame entered past its marker has no record, and its
    // codeword, nearly all silence, would match those records, so it is left out.
    ap_expect_all();
    foreach (ap_frames[f])
      if (ap_frames[f].skip >= ap_frames[f].shape.marker_beats) ap_frames[f].found = 1'b0;
    final_records(list);
    next = 0;
    unmatched = 0;
    foreach (list[i]) begin
      int f;
      if (!list[i].flag(F_HAS_DATA)) continue;
      f = -1;
      for (int g = next; g < ap_frames.size(); g++) begin
        if (ap_frames[g].found && bytes_differing(list[i].data, ap_frames[g].decided) == 0) begin
          f = g;
          break;
        end
      end
      if (f < 0) begin
        unmatched++;
        continue;
      end
      begin
        logic [7:0] status[STATUS_BYTES];
        for (int g = next; g < f; g++)
          check(!ap_frames[g].required, $sformatf("frame %0d: required but without a record", g));
        ap_frames[f].matched_seq = int'(list[i].seq());
        ap_expected_status(ap_frames[f], list[i].seq(), status);
        compare_status(list[i], status, $sformatf("seq %0d (frame %0d)", list[i].seq(), f));
        next = f + 1;
      end
    end
    for (int g = next; g < ap_frames.size(); g++)
      check(!ap_frames[g].required, $sformatf("frame %0d: required but without a record", g));
    $display("%0d records, %0d with data matching no frame", list.size(), unmatched);
    ap_check_counters();
    sync_lock_summary($sformatf("with %0d apertures at M = 16", N_APERTURE), period, worst_clean,
                      worst_marker);
    ap_free();
  endtask
