  localparam int unsigned IRQ_ENC_LEN_ERR = 12;

  // user TLAST beats and first encoded beats, one entry a frame
  longint unsigned enc_user_last[$];
  longint unsigned enc_tx_start[$];
  bit              enc_tx_first = 1'b1;

  // an encoded run watched for gaps, from its first beat to the TLAST of its last frame
  bit              enc_run_on = 1'b0;
  bit              enc_run_started = 1'b0;
  int unsigned     enc_run_frames = 0;
  int unsigned     enc_run_lasts = 0;
  longint unsigned enc_run_gaps = 0;
  longint unsigned enc_run_last_cycle[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (data_tvalid && data_tready && data_tlast) enc_user_last.push_back(cycle);
      if (tx_tvalid && tx_tready) begin
        if (enc_tx_first) enc_tx_start.push_back(cycle);
        enc_tx_first = tx_tlast;
      end
      if (enc_run_on) begin
        if (tx_tvalid && tx_tready) begin
          enc_run_started = 1'b1;
          if (tx_tlast) begin
            enc_run_lasts++;
            enc_run_last_cycle.push_back(cycle);
          end
        end else if (enc_run_started && enc_run_lasts < enc_run_frames) begin
          enc_run_gaps++;
        end
      end
    end
  end

  // a frame of given user bytes: short ones padded with zero bytes, long ones cut
  function automatic top_frame encoder_frame(input int mode, input int rate,
                                             input logic [7:0] bytes[$]);
    int       h;
    top_frame frame;
    h = apz_m_new(mode + 4, rate, NZ_MAX, LLR_W, SM_W, N_OUTER, WIN_LEN);
    check(h >= 0, "model: no context for the build's parameters");
    for (int i = 0; i < apz_m_data_bytes(h); i++)
      apz_m_set_data_byte(h, i, (i < bytes.size()) ? int'(bytes[i]) : 0);
    apz_m_encode(h);
    apz_m_channel_clean(h, PULSE);
    frame = new(h, mode, rate, layout(mode, rate));
    return frame;
  endfunction

  // sends bytes eight a beat with one beat's TKEEP replaced, and expects the frame of the bytes
  // that the beats contribute: those before the first cleared TKEEP bit of each beat
  function automatic top_frame send_odd_frame(input int mode, input int rate,
                                              input logic [7:0] bytes[$], input int odd_beat,
                                              input logic [7:0] odd_keep);
    logic [7:0] taken[$];
    top_frame   frame;
    int         beats;
    beats = (bytes.size() + 7) / 8;
    for (int b = 0; b < beats; b++) begin
      logic [63:0] data;
      logic [ 7:0] keep;
      data = '0;
      keep = '0;
      for (int k = 0; k < 8 && 8 * b + k < bytes.size(); k++) begin
        data[8*k+:8] = bytes[8*b+k];
        keep[k] = 1'b1;
      end
      if (b == odd_beat) keep = odd_keep;
      u_data_source.push(data, keep, b == beats - 1);
      for (int k = 0; k < 8 && keep[k]; k++) taken.push_back(data[8*k+:8]);
    end
    frame = encoder_frame(mode, rate, taken);
    user_frames_sent = 1'b1;
    tx_expected.push_back(frame);
    $display("%s user frame of %0d bytes sent as %0d: %0d bytes taken", mode_name(mode, rate),
             bytes.size(), beats, taken.size());
    return frame;
  endfunction

  function automatic void random_bytes(input int count, input int byte_seed,
                                       ref logic [7:0] bytes[$]);
    logic [31:0] state;
    state = 32'(byte_seed) ^ 32'h51ED_270B;
    bytes.delete();
    for (int i = 0; i < count; i++) begin
      state = rng_next(state);
      bytes.push_back(state[7:0]);
    end
  endfunction

  // every user TLAST taken before the first encoded beat of its frame
  function automatic void check_release_order(input string what);
    check_eq(enc_tx_start.size(), enc_user_last.size(), $sformatf(
             "%s: encoded frames against user frames", what));
    foreach (enc_tx_start[i]) begin
      if (i < enc_user_last.size())
        check(enc_tx_start[i] > enc_user_last[i], $sformatf(
              "%s: frame %0d on o_tx at cycle %0d before its user TLAST at %0d", what, i,
              enc_tx_start[i], enc_user_last[i]));
    end
  endfunction

  // frames back to back at M = 16 with the output always ready: no cycle without a beat
  task automatic encoder_throughput(input int rate, input int frames_run, ref top_frame frames[$]);
    int period;
    period = frame_beats(MODE_M16);
    u_tx_sink.ready_percent = 100;
    u_data_source.gap_percent = 0;
    set_encoder(MODE_M16, rate);
    enc_run_started = 1'b0;
    enc_run_frames = frames_run;
    enc_run_lasts = 0;
    enc_run_gaps = 0;
    enc_run_last_cycle.delete();
    enc_run_on = 1'b1;
    for (int i = 0; i < frames_run; i++) begin
      frames.push_back(new_frame(seed * 1000 + frames.size(), 0, 0, MODE_M16, rate));
      send_user_frame(frames[$]);
    end
    encoder_wait_idle(4 * frames_run * period, $sformatf("throughput, %s", mode_name(MODE_M16,
                                                                                    rate)));
    enc_run_on = 1'b0;
    check_eq(enc_run_lasts, frames_run, "throughput: frames seen");
    check_eq(enc_run_gaps, 0, $sformatf("throughput, %s: cycles without a beat between frames",
                                        mode_name(MODE_M16, rate)));
    for (int i = 1; i < enc_run_last_cycle.size(); i++) begin
      check_eq(enc_run_last_cycle[i] - enc_run_last_cycle[i-1], period, $sformatf(
               "throughput, %s: cycles from frame %0d to frame %0d", mode_name(MODE_M16, rate),
               i - 1, i));
      $display("MEASURED encoder, %s: frame %0d followed frame %0d after %0d cycles (frame period %0d beats)",
               mode_name(MODE_M16, rate), i, i - 1, enc_run_last_cycle[i] - enc_run_last_cycle[i-1],
               period);
    end
  endtask

  // M = 16 at both rates: frames back to back without gaps, back-pressure, wrong lengths
  task automatic test_encoder();
    localparam int FRAMES_RUN = 2;
    top_frame        frames[$];
    logic     [ 7:0] bytes [$];
    longint unsigned waiting;
    int unsigned     sent;
    int              full;
    u_watchdog.set_limit(300_000);
    set_ctrl(1'b0, 1'b0);

    encoder_throughput(RATE_12, FRAMES_RUN, frames);
    encoder_throughput(RATE_23, FRAMES_RUN, frames);
    reg_check(REG_CNT_ENC_LEN_ERR, 32'hFFFF_FFFF, 0, "CNT_ENC_LEN_ERR after frames of the right length");
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_ENC_LEN_ERR), 0, "IRQ_STATUS.ENC_LEN_ERR");
    sent = 2 * FRAMES_RUN;

    // wrong lengths at rate 1/2 under back-pressure on the encoded output and gaps in the user
    // beats: short, long, a sparse last beat and a sparse middle beat
    u_tx_sink.ready_percent = 75;
    u_data_source.gap_percent = 30;
    set_encoder(MODE_M16, RATE_12);
    waiting = u_tx_sink.cycles_waiting;
    full = frame_bytes(RATE_12);
    random_bytes(full - 40, seed * 7 + 1, bytes);
    frames.push_back(send_odd_frame(MODE_M16, RATE_12, bytes, -1, 8'h00));

    // the counters wait for the TLAST of the encoded frame
    while (tx_frames_checked < sent || tx_beat < frame_beats(MODE_M16) / 2) @(posedge clk);
    reg_check(REG_CNT_ENC_LEN_ERR, 32'hFFFF_FFFF, 0, "CNT_ENC_LEN_ERR while the short frame is sent");
    reg_check(REG_CNT_ENC_FRAMES, 32'hFFFF_FFFF, sent, "CNT_ENC_FRAMES while the short frame is sent");
    while (tx_frames_checked <= sent) @(posedge clk);
    wait_cycles(4);
    reg_check(REG_CNT_ENC_LEN_ERR, 32'hFFFF_FFFF, 1, "CNT_ENC_LEN_ERR after the short frame");
    random_bytes(full + 60, seed * 7 + 2, bytes);
    frames.push_back(send_odd_frame(MODE_M16, RATE_12, bytes, -1, 8'h00));
    random_bytes(full, seed * 7 + 3, bytes);
    frames.push_back(send_odd_frame(MODE_M16, RATE_12, bytes, (full + 7) / 8 - 1, 8'hF7));
    random_bytes(full, seed * 7 + 4, bytes);
    frames.push_back(send_odd_frame(MODE_M16, RATE_12, bytes, 50, 8'h3F));
    encoder_wait_idle(12 * frame_beats(MODE_M16), "wrong lengths at rate 1/2");
    sent += 4;

    // rate 2/3: a short frame, then one of the right length
    set_encoder(MODE_M16, RATE_23);
    random_bytes(frame_bytes(RATE_23) - 55, seed * 7 + 5, bytes);
    frames.push_back(send_odd_frame(MODE_M16, RATE_23, bytes, -1, 8'h00));
    random_bytes(frame_bytes(RATE_23), seed * 7 + 6, bytes);
    frames.push_back(send_odd_frame(MODE_M16, RATE_23, bytes, -1, 8'h00));
    encoder_wait_idle(8 * frame_beats(MODE_M16), "wrong length at rate 2/3");
    sent += 2;

    check(u_tx_sink.cycles_waiting > waiting, "back-pressure: i_tx_tready never held the encoder");
    wait_cycles(20);
    check_eq(tx_frames_checked, sent, "encoded frames checked against the model");
    reg_check(REG_CNT_ENC_FRAMES, 32'hFFFF_FFFF, sent, "CNT_ENC_FRAMES");
    reg_check(REG_CNT_ENC_LEN_ERR, 32'hFFFF_FFFF, 5, "CNT_ENC_LEN_ERR");
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_ENC_LEN_ERR), 32'(1 << IRQ_ENC_LEN_ERR),
              "IRQ_STATUS.ENC_LEN_ERR after the wrong lengths");
    check_release_order("M = 16");
    reg_check(REG_NEXT_SEQ, 32'hFFFF, 0, "NEXT_SEQ with loopback off and no job");
    free_frames(frames);
  endtask

  // M = 32, 64 and 128 at both rates, ENC_CTRL written for the next frame while the last one is
  // still encoded
  task automatic test_encoder_modes();
    top_frame frames[$];
    int       beats;
    u_watchdog.set_limit(400_000);
    set_ctrl(1'b0, 1'b0);
    u_tx_sink.ready_percent = 95;
    u_data_source.gap_percent = 20;
    beats = 0;
    for (int mode = MODE_M32; mode <= MODE_M128; mode++) begin
      for (int rate = RATE_12; rate <= RATE_23; rate++) begin
        while (u_data_source.pending() != 0) @(posedge clk);
        set_encoder(mode, rate);
        frames.push_back(new_frame(seed * 1000 + frames.size(), 0, 0, mode, rate));
        send_user_frame(frames[$]);
        beats += frame_beats(mode);
      end
    end
    encoder_wait_idle(2 * beats, "every M and rate");
    wait_cycles(20);
    check_eq(tx_frames_checked, frames.size(), "encoded frames checked against the model");
    check(u_tx_sink.cycles_waiting != 0, "i_tx_tready never held the encoder");
    reg_check(REG_CNT_ENC_FRAMES, 32'hFFFF_FFFF, frames.size(), "CNT_ENC_FRAMES");
    reg_check(REG_CNT_ENC_LEN_ERR, 32'hFFFF_FFFF, 0, "CNT_ENC_LEN_ERR");
    check_release_order("every M and rate");
    free_frames(frames);
  endtask
