module tb_encoder;
  timeunit 1ns; timeprecision 1ps;

  import apz_pkg::*;
  import apz_model_pkg::*;

  localparam longint WATCHDOG_CYCLES = 4_000_000;
  localparam int unsigned IDLE_TIMEOUT = 200_000;
  localparam int unsigned MODEL_NZ_MAX = 4;
  localparam int unsigned MODEL_LLR_W = 6;
  localparam int unsigned MODEL_SM_W = 8;
  localparam int unsigned MODEL_N_OUTER = 8;
  localparam int unsigned MODEL_WIN_LEN = 32;

  typedef enum int {
    READY_ALWAYS = 0,
    READY_RANDOM = 1,
    READY_NEVER  = 2
  } ready_mode_e;

  // one user frame as offered at the input, eight bytes a beat
  class in_frame;
    byte unsigned       data  [$];
    logic         [7:0] keep  [$];
    mode_e              mode;
    rate_e              rate;
    count_t             pulse;
  endclass

  // one expected codeword, its slot stream held by the model
  class exp_frame;
    int handle;
    int pulse;
    bit len_err;
    int beats;
    int id;
  endclass

  logic                clk;
  logic                rst_n;
  logic                dp_rst_n;

  // the job manager's soft-reset state, high through the drain ahead of the datapath reset
  logic                soft_drain = 1'b0;
  logic                soft_busy;
  assign soft_busy = soft_drain || (rst_n && !dp_rst_n);

  logic                cfg_enable;
  mode_e               cfg_mode;
  rate_e               cfg_rate;
  count_t              cfg_pulse;

  logic                data_tvalid;
  logic                data_tready;
  logic   [      63:0] data_tdata;
  logic   [       7:0] data_tkeep;
  logic                data_tlast;

  logic                tx_tvalid;
  logic                tx_tready;
  logic   [BEAT_W-1:0] tx_tdata;
  logic                tx_tlast;

  logic                ev_frame;
  logic                ev_len_err;

  apz_encoder u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_dp_rst_n   (dp_rst_n),
      .i_soft_busy  (soft_busy),
      .i_cfg_enable (cfg_enable),
      .i_cfg_mode   (cfg_mode),
      .i_cfg_rate   (cfg_rate),
      .i_cfg_pulse  (cfg_pulse),
      .i_data_tvalid(data_tvalid),
      .o_data_tready(data_tready),
      .i_data_tdata (data_tdata),
      .i_data_tkeep (data_tkeep),
      .i_data_tlast (data_tlast),
      .o_tx_tvalid  (tx_tvalid),
      .i_tx_tready  (tx_tready),
      .o_tx_tdata   (tx_tdata),
      .o_tx_tlast   (tx_tlast),
      .o_ev_frame   (ev_frame),
      .o_ev_len_err (ev_len_err)
  );

  int passed;
  int failed;
  longint cycle;
  int next_id;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 40) $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  // clock
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // input driver
  in_frame in_q         [$];
  in_frame drive_frame;
  int      drive_beat;
  bit      input_gaps;
  bit      abort_input;
  bit      in_handshake;
  longint  in_beats;

  always @(posedge clk) begin
    in_handshake = data_tvalid && data_tready;
    if (in_handshake) in_beats++;
  end

  always @(negedge clk) begin
    if (abort_input) begin
      in_q.delete();
      drive_frame = null;
      data_tvalid = 1'b0;
    end else begin
      if (data_tvalid && in_handshake) begin
        drive_beat++;
        if (drive_beat == drive_frame.keep.size()) drive_frame = null;
      end
      if (!data_tvalid || in_handshake) begin
        if (drive_frame == null && in_q.size() > 0) begin
          drive_frame = in_q.pop_front();
          drive_beat  = 0;
        end
        if (drive_frame != null && !(input_gaps && $urandom_range(99) < 25)) begin
          // settings count only with the first beat, so they change at random later
          if (drive_beat == 0) begin
            cfg_mode  = drive_frame.mode;
            cfg_rate  = drive_frame.rate;
            cfg_pulse = drive_frame.pulse;
          end else begin
            cfg_mode  = mode_e'($urandom_range(3));
            cfg_rate  = rate_e'($urandom_range(1));
            cfg_pulse = count_t'($urandom());
          end
          for (int b = 0; b < 8; b++) data_tdata[8*b+:8] = drive_frame.data[8*drive_beat+b];
          data_tkeep  = drive_frame.keep[drive_beat];
          data_tlast  = (drive_beat == drive_frame.keep.size() - 1);
          data_tvalid = 1'b1;
        end else begin
          data_tvalid = 1'b0;
          data_tdata  = 64'({$urandom(), $urandom()});
          data_tkeep  = 8'($urandom());
          data_tlast  = 1'($urandom());
        end
      end
    end
  end

  // output ready
  ready_mode_e ready_mode;
  int          ready_pct;

  always @(negedge clk) begin
    case (ready_mode)
      READY_ALWAYS: tx_tready = 1'b1;
      READY_RANDOM: tx_tready = ($urandom_range(99) < ready_pct);
      default:      tx_tready = 1'b0;
    endcase
  end

  // output monitor
  exp_frame exp_q              [$];
  exp_frame mon_frame;
  int       mon_beat;
  bit       mon_ok;
  bit       mon_drop_after_one;
  bit       ev_due;
  bit       ev_len_due;
  bit       prev_rst_n;
  bit       prev_dp_rst_n;
  longint   start_cycle        [$];
  int       start_beats        [$];
  int       frames_done;

  function automatic void release_frame(input exp_frame frame);
    if (frame != null) apz_m_free(frame.handle);
  endfunction

  function automatic void flush_expected();
    foreach (exp_q[i]) release_frame(exp_q[i]);
    exp_q.delete();
  endfunction

  task automatic take_beat();
    bit beat_ok;
    bit is_last;
    if (mon_frame == null) begin
      if (exp_q.size() == 0) begin
        check(1'b0, $sformatf("unexpected output beat %h last %0b", tx_tdata, tx_tlast));
        return;
      end
      mon_frame = exp_q.pop_front();
      mon_beat = 0;
      mon_ok = 1'b1;
      start_cycle.push_back(cycle);
      start_beats.push_back(mon_frame.beats);
    end

    beat_ok = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (int'(tx_tdata[COUNT_W*lane+:COUNT_W]) != apz_m_tx_count(
              mon_frame.handle, mon_beat, lane, mon_frame.pulse
          ))
        beat_ok = 1'b0;
    end
    is_last = (mon_beat == mon_frame.beats - 1);
    if (tx_tlast != is_last) beat_ok = 1'b0;
    if (!beat_ok && mon_ok) begin
      $display("frame %0d beat %0d: got %h last %0b", mon_frame.id, mon_beat, tx_tdata, tx_tlast);
      for (int lane = LANES - 1; lane >= 0; lane--) begin
        $write("%0h", apz_m_tx_count(mon_frame.handle, mon_beat, lane, mon_frame.pulse));
      end
      $display(" expected, last %0b", is_last);
    end
    mon_ok &= beat_ok;
    mon_beat++;

    if (is_last) begin
      check(mon_ok, $sformatf("codeword %0d matches the model", mon_frame.id));
      ev_due = 1'b1;
      ev_len_due = mon_frame.len_err;
      frames_done++;
      release_frame(mon_frame);
      mon_frame = null;
    end else if (mon_drop_after_one) begin
      check(mon_ok, $sformatf("held beat of codeword %0d matches the model", mon_frame.id));
      release_frame(mon_frame);
      mon_frame = null;
    end
    mon_drop_after_one = 1'b0;
  endtask

  always @(posedge clk) begin
    bit accepted;
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end

    // counter events follow the accepted tlast beat by one cycle
    if (rst_n && prev_rst_n) begin
      if (ev_due || ev_frame) check(ev_frame == ev_due, "frame event");
      if (ev_due || ev_len_err) check(ev_len_err == (ev_due && ev_len_due), "length error event");
    end
    ev_due   = 1'b0;

    accepted = tx_tvalid && tx_tready;
    if (!rst_n) begin
      if (prev_rst_n) begin
        flush_expected();
        release_frame(mon_frame);
        mon_frame = null;
        mon_drop_after_one = 1'b0;
      end
    end else begin
      if (accepted) take_beat();
      if (!dp_rst_n && prev_dp_rst_n) begin
        // a beat offered before the soft reset is still delivered
        if (tx_tvalid && !accepted) begin
          if (mon_frame == null && exp_q.size() > 0) begin
            mon_frame = exp_q.pop_front();
            mon_beat = 0;
            mon_ok = 1'b1;
          end
          mon_drop_after_one = 1'b1;
        end else begin
          release_frame(mon_frame);
          mon_frame = null;
        end
        flush_expected();
      end
    end
    prev_rst_n = rst_n;
    prev_dp_rst_n = dp_rst_n;
  end

  // frame construction
  function automatic int keep_taken(input logic [7:0] keep);
    int bytes;
    bytes = 0;
    while (bytes < 8 && keep[bytes]) bytes++;
    return bytes;
  endfunction

  // offers a frame of the model's random data, cut or extended to length bytes (-1 for the
  // right length); last_keep overrides the tkeep of the last beat
  task automatic offer_frame(input mode_e mode, input rate_e rate, input int pulse, input int seed,
                             input int length = -1, input int last_keep = -1);
    in_frame      frame;
    exp_frame     expected;
    int           handle;
    int           data_bytes;
    int           beats;
    int           taken;
    int           sent;
    byte unsigned bytes      [$];

    handle = apz_m_new(
        4 + int'(mode),
        int'(rate),
        MODEL_NZ_MAX,
        MODEL_LLR_W,
        MODEL_SM_W,
        MODEL_N_OUTER,
        MODEL_WIN_LEN
    );
    if (handle < 0) $fatal(1, "apz_m_new refused the mode");
    apz_m_data_random(handle, seed);
    data_bytes = apz_m_data_bytes(handle);
    sent = (length < 0) ? data_bytes : length;

    frame = new();
    frame.mode = mode;
    frame.rate = rate;
    frame.pulse = count_t'(pulse);
    beats = (sent == 0) ? 1 : (sent + 7) / 8;
    for (int i = 0; i < 8 * beats; i++) begin
      if (i < sent && i < data_bytes) frame.data.push_back(8'(apz_m_data_byte(handle, i)));
      else frame.data.push_back(8'($urandom()));
    end
    for (int b = 0; b < beats; b++) begin
      if (b < beats - 1) frame.keep.push_back(8'hff);
      else if (last_keep >= 0) frame.keep.push_back(8'(last_keep));
      else if (sent % 8 == 0 && sent > 0) frame.keep.push_back(8'hff);
      else frame.keep.push_back(8'((1 << (sent % 8)) - 1));
    end

    // the encoder takes the leading kept bytes of every beat, then pads or cuts
    taken = 0;
    foreach (frame.keep[b]) begin
      int n;
      n = keep_taken(frame.keep[b]);
      for (int i = 0; i < n; i++) bytes.push_back(frame.data[8*b+i]);
    end
    taken = bytes.size();
    for (int i = 0; i < data_bytes; i++) begin
      apz_m_set_data_byte(handle, i, (i < taken) ? int'(bytes[i]) : 0);
    end
    apz_m_encode(handle);

    expected = new();
    expected.handle = handle;
    expected.pulse = pulse;
    expected.len_err = (taken != data_bytes);
    expected.beats = apz_m_frame_beats(handle);
    expected.id = next_id++;
    check(expected.beats == int'(mode_frame_beats(mode)), "model frame period agrees");
    exp_q.push_back(expected);
    in_q.push_back(frame);
  endtask

  task automatic wait_idle(input string what);
    int waited;
    waited = 0;
    while ((in_q.size() > 0 || drive_frame != null || exp_q.size() > 0 || mon_frame != null) &&
           waited < IDLE_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    check(waited < IDLE_TIMEOUT, $sformatf("%s: all codewords delivered", what));
    repeat (20) @(posedge clk);
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  // phases
  task automatic phase_random_backpressure();
    ready_mode = READY_RANDOM;
    ready_pct  = 60;
    input_gaps = 1'b1;
    for (int i = 0; i < 4; i++) offer_frame(MODE_M16, RATE_1_2, 1 + i * 4, 100 + i);
    wait_idle("m16 rate 1/2 with back-pressure");
  endtask

  task automatic phase_all_modes();
    ready_mode = READY_RANDOM;
    ready_pct  = 80;
    input_gaps = 1'b1;
    for (int m = 0; m < 4; m++) begin
      for (int r = 0; r < 2; r++) begin
        for (int i = 0; i < 2; i++) begin
          offer_frame(mode_e'(m), rate_e'(r), 15 - 2 * m - i, 200 + 10 * m + 2 * r + i);
        end
      end
    end
    wait_idle("every mode and rate, mixed back to back");
  endtask

  // span of the interleave-buffer writes of one codeword, the encoder's input processing time
  longint write_first;
  longint write_last;
  longint write_span_max;
  bit     write_open;

  always @(posedge clk) begin
    if (!rst_n || !dp_rst_n) begin
      write_open = 1'b0;
    end else begin
      if (u_dut.wr_valid) begin
        if (!write_open) write_first = cycle;
        write_open = 1'b1;
        write_last = cycle;
      end
      if (u_dut.frame_done && write_open) begin
        if (write_last - write_first + 1 > write_span_max)
          write_span_max = write_last - write_first + 1;
        write_open = 1'b0;
      end
    end
  end

  task automatic phase_throughput(input mode_e mode, input rate_e rate);
    int frames;
    bit gapless;
    string name;
    frames = 4;
    name = $sformatf("m%0d rate %s", 16 << int'(mode), (rate == RATE_2_3) ? "2/3" : "1/2");
    ready_mode = READY_ALWAYS;
    input_gaps = 1'b0;
    start_cycle.delete();
    start_beats.delete();
    write_span_max = 0;
    for (int i = 0; i < frames; i++)
      offer_frame(mode, rate, 9, 300 + 10 * int'(mode) + i + 5 * int'(rate));
    wait_idle($sformatf("throughput %s", name));
    gapless = (start_cycle.size() == frames);
    for (int i = 1; i < start_cycle.size(); i++) begin
      if (start_cycle[i] - start_cycle[i-1] != longint'(start_beats[i-1])) gapless = 1'b0;
      $display("throughput %s: codeword %0d starts %0d cycles after the previous one, period %0d",
               name, i, start_cycle[i] - start_cycle[i-1], start_beats[i-1]);
    end
    check(gapless, $sformatf("one codeword per frame period at %s", name));
    $display("throughput %s: input processing %0d cycles a codeword", name, write_span_max);
    check(write_span_max == N_CODED / 4, $sformatf(
          "input processing within %0d cycles at %s", N_CODED / 4, name));
  endtask

  task automatic phase_length_errors();
    ready_mode = READY_RANDOM;
    ready_pct  = 90;
    input_gaps = 1'b1;
    offer_frame(MODE_M16, RATE_1_2, 5, 400, 500);
    offer_frame(MODE_M16, RATE_1_2, 5, 401);
    offer_frame(MODE_M16, RATE_1_2, 6, 402, 939);
    offer_frame(MODE_M16, RATE_1_2, 7, 403, 941);
    offer_frame(MODE_M32, RATE_1_2, 8, 404, 1000);
    offer_frame(MODE_M16, RATE_1_2, 9, 405, 2000);
    offer_frame(MODE_M16, RATE_1_2, 10, 406, 0);
    offer_frame(MODE_M16, RATE_1_2, 11, 407, 1);
    offer_frame(MODE_M16, RATE_2_3, 12, 408, 1254);
    offer_frame(MODE_M16, RATE_2_3, 13, 409, 1256);
    offer_frame(MODE_M64, RATE_2_3, 14, 410, 100);
    offer_frame(MODE_M16, RATE_2_3, 15, 411);
    // a sparse keep counts its leading kept bytes only: 936 + 3 bytes here
    offer_frame(MODE_M16, RATE_1_2, 3, 412, 940, 8'b1111_0111);
    offer_frame(MODE_M16, RATE_1_2, 4, 413);
    wait_idle("wrong-length frames");
  endtask

  task automatic phase_enable();
    longint beats_before;
    bit refused;
    ready_mode = READY_ALWAYS;
    input_gaps = 1'b0;
    cfg_enable = 1'b0;
    offer_frame(MODE_M16, RATE_1_2, 7, 450);
    refused = 1'b1;
    repeat (50) begin
      @(posedge clk);
      if (data_tvalid && data_tready) refused = 1'b0;
    end
    check(refused, "no frame starts while disabled");
    cfg_enable = 1'b1;
    wait_idle("frame after enable");

    // disabling inside a frame lets that frame finish
    beats_before = in_beats;
    offer_frame(MODE_M16, RATE_2_3, 8, 451);
    while (in_beats < beats_before + 30) @(posedge clk);
    cfg_enable = 1'b0;
    wait_idle("frame disabled after its start");
    cfg_enable = 1'b1;
  endtask

  // the first cycle after a reset: report whether the presented beat was taken
  task automatic first_cycle_taken(input string what);
    @(posedge clk);
    check(data_tvalid && data_tready, $sformatf("%s: input taken in the first cycle", what));
  endtask

  task automatic phase_soft_reset_input();
    longint beats_before;
    ready_mode = READY_RANDOM;
    ready_pct  = 90;
    input_gaps = 1'b1;

    // interrupt a frame in its input, its tail is still offered afterwards and must vanish
    offer_frame(MODE_M16, RATE_1_2, 6, 500);
    beats_before = in_beats;
    while (in_beats < beats_before + 40) @(posedge clk);
    input_gaps = 1'b0;
    @(negedge clk);
    dp_rst_n = 1'b0;
    repeat (3) @(negedge clk);
    offer_frame(MODE_M16, RATE_1_2, 9, 502);
    repeat (2) @(negedge clk);
    dp_rst_n = 1'b1;
    first_cycle_taken("soft reset inside a frame");
    wait_idle("frame after a soft reset inside a frame");
    check(frames_done > 0, "frames delivered");

    // soft reset between frames, a new frame presented in the first cycle after it
    @(negedge clk);
    dp_rst_n = 1'b0;
    repeat (2) @(negedge clk);
    input_gaps = 1'b0;
    offer_frame(MODE_M32, RATE_2_3, 10, 503);
    repeat (3) @(negedge clk);
    dp_rst_n = 1'b1;
    first_cycle_taken("soft reset between frames");
    wait_idle("frame after a soft reset between frames");
  endtask

  task automatic phase_soft_reset_output();
    logic [BEAT_W-1:0] held_data;
    logic              held_last;
    bit                stable;
    int                taken_frames;

    ready_mode = READY_RANDOM;
    ready_pct  = 70;
    input_gaps = 1'b0;
    offer_frame(MODE_M32, RATE_1_2, 11, 600);
    offer_frame(MODE_M32, RATE_1_2, 12, 601);
    taken_frames = frames_done;

    // stall the output in the middle of the first codeword
    while (mon_frame == null || mon_beat < 1500) @(posedge clk);
    ready_mode = READY_NEVER;
    while (!tx_tvalid) @(posedge clk);
    @(negedge clk);
    held_data = tx_tdata;
    held_last = tx_tlast;

    dp_rst_n = 1'b0;
    stable = 1'b1;
    repeat (6) begin
      @(posedge clk);
      stable &= tx_tvalid && (tx_tdata == held_data) && (tx_tlast == held_last);
    end
    offer_frame(MODE_M16, RATE_2_3, 13, 602);
    @(negedge clk);
    dp_rst_n = 1'b1;
    first_cycle_taken("soft reset with a held output beat");
    repeat (30) begin
      stable &= tx_tvalid && (tx_tdata == held_data) && (tx_tlast == held_last);
      @(posedge clk);
    end
    check(stable, "held output beat unchanged across the soft reset");
    ready_mode = READY_RANDOM;
    wait_idle("frame after a soft reset with a held output beat");
    check(frames_done == taken_frames + 1, "only the frame after the reset is delivered");

    // soft reset while the output streams without back-pressure: nothing follows the last
    // beat accepted before the reset
    ready_mode = READY_ALWAYS;
    offer_frame(MODE_M16, RATE_1_2, 14, 603);
    offer_frame(MODE_M16, RATE_1_2, 15, 604);
    taken_frames = frames_done;
    while (mon_frame == null || mon_beat < 2000) @(posedge clk);
    @(negedge clk);
    while (!tx_tvalid) @(negedge clk);
    soft_drain = 1'b1;
    repeat (5) begin
      @(negedge clk);
      check(!tx_tvalid, "no new beat offered after the soft reset begins");
    end
    dp_rst_n   = 1'b0;
    soft_drain = 1'b0;
    repeat (4) @(negedge clk);
    offer_frame(MODE_M16, RATE_1_2, 1, 605);
    @(negedge clk);
    dp_rst_n = 1'b1;
    wait_idle("frame after a soft reset of a streaming output");
    check(frames_done == taken_frames + 1, "streaming output stops at the soft reset");
  endtask

  task automatic phase_hard_reset();
    int taken_frames;
    bit quiet;
    ready_mode = READY_RANDOM;
    ready_pct  = 85;
    input_gaps = 1'b1;
    offer_frame(MODE_M16, RATE_1_2, 2, 700);
    offer_frame(MODE_M16, RATE_2_3, 3, 701);
    offer_frame(MODE_M16, RATE_1_2, 4, 702);
    while (mon_frame == null || mon_beat < 900) @(posedge clk);

    @(negedge clk);
    rst_n = 1'b0;
    abort_input = 1'b1;
    repeat (2) @(negedge clk);
    abort_input = 1'b0;
    quiet = 1'b1;
    repeat (3) begin
      @(posedge clk);
      quiet &= !tx_tvalid && !data_tready;
    end
    check(quiet, "hard reset clears the output and refuses input");
    taken_frames = frames_done;
    input_gaps   = 1'b0;
    offer_frame(MODE_M16, RATE_1_2, 5, 703);
    offer_frame(MODE_M64, RATE_1_2, 6, 704);
    @(negedge clk);
    rst_n = 1'b1;
    first_cycle_taken("hard reset");
    wait_idle("frames after a hard reset");
    check(frames_done == taken_frames + 2, "both frames after the hard reset delivered");
  endtask

  initial begin
    passed = 0;
    failed = 0;
    cycle = 0;
    next_id = 0;
    frames_done = 0;
    in_beats = 0;
    abort_input = 1'b0;
    input_gaps = 1'b0;
    ready_mode = READY_ALWAYS;
    ready_pct = 100;
    prev_rst_n = 1'b0;
    prev_dp_rst_n = 1'b0;
    mon_drop_after_one = 1'b0;
    cfg_enable = 1'b1;
    cfg_mode = MODE_M16;
    cfg_rate = RATE_1_2;
    cfg_pulse = 4'd1;
    data_tvalid = 1'b0;
    rst_n = 1'b0;
    dp_rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    dp_rst_n = 1'b1;

    phase_random_backpressure();
    phase_all_modes();
    for (int m = 0; m < 4; m++) begin
      phase_throughput(mode_e'(m), RATE_1_2);
      phase_throughput(mode_e'(m), RATE_2_3);
    end
    phase_length_errors();
    phase_enable();
    phase_soft_reset_input();
    phase_soft_reset_output();
    phase_hard_reset();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_encoder failed");
    $finish;
  end

endmodule
