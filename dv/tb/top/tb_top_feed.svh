  // slot input items: a model frame from a start beat, or beats of silence or of noise
  localparam int FEED_SILENCE = -1;
  localparam int FEED_NOISE = -2;

  typedef struct {
    int h;
    int start;
    int beats;
  } feed_item_t;

  feed_item_t      feed_q[$];
  bit              feed_on = 1'b0;
  int              feed_beat = -1;
  int unsigned     feed_depth = 3;
  int unsigned     feed_items_done = 0;
  longint unsigned feed_pushed = 0;
  longint unsigned feed_item_start[$];
  logic     [31:0] feed_rng = 32'h0BAD_5EED;

  // keeps a few beats queued in the source, so that a stop takes effect within a few beats
  always @(posedge clk) begin
    if (feed_on) begin
      while (u_slot_source.pending() < feed_depth && feed_q.size() != 0) begin
        logic [63:0] data;
        logic [15:0] erased;
        if (feed_beat < 0) begin
          feed_beat = feed_q[0].start;
          feed_item_start.push_back(feed_pushed);
        end
        data = '0;
        erased = '0;
        if (feed_q[0].h >= 0) begin
          for (int lane = 0; lane < LANES; lane++) begin
            data = set_lane(data, lane, apz_m_rx_count(feed_q[0].h, feed_beat, lane));
            erased[lane] = 1'(apz_m_rx_erased(feed_q[0].h, feed_beat, lane));
          end
        end else if (feed_q[0].h == FEED_NOISE) begin
          feed_rng = rng_next(feed_rng);
          data[31:0] = feed_rng;
          feed_rng = rng_next(feed_rng);
          data[63:32] = feed_rng;
          feed_rng = rng_next(feed_rng);
          erased = feed_rng[15:0];
        end
        u_slot_source.push(data, erased);
        feed_pushed++;
        feed_beat++;
        if (feed_beat == feed_q[0].beats) begin
          void'(feed_q.pop_front());
          feed_beat = -1;
          feed_items_done++;
        end
      end
    end
  end

  function automatic void feed_frame(input int h, input int start = 0);
    feed_item_t item;
    item.h = h;
    item.start = start;
    item.beats = apz_m_frame_beats(h);
    feed_q.push_back(item);
  endfunction

  function automatic void feed_silence(input int beats);
    feed_item_t item;
    item.h = FEED_SILENCE;
    item.start = 0;
    item.beats = beats;
    feed_q.push_back(item);
  endfunction

  function automatic void feed_noise(input int beats);
    feed_item_t item;
    item.h = FEED_NOISE;
    item.start = 0;
    item.beats = beats;
    feed_q.push_back(item);
  endfunction

  // stops the input after the beats already queued, which the ingest takes while out of reset
  task automatic feed_stop();
    feed_on = 1'b0;
    feed_q.delete();
    feed_beat = -1;
    while (u_slot_source.pending() != 0 || slot_tvalid) @(posedge clk);
  endtask

  // the slot input has no back-pressure, so a frame waits until a buffer will be free for its
  // codeword: at most held accepted codewords without a record (two, or one while the codeword
  // ahead waits for VERIFY in the third buffer). Clearing run ends the wait early, and a time-out
  // of 0 sets no limit.
  task automatic feed_pace(input int held, input longint unsigned timeout, ref bit run,
                           input string what);
    logic     [31:0] next_seq;
    longint unsigned start;
    start = cycle;
    forever begin
      reg_read(REG_NEXT_SEQ, next_seq);
      if (!run || int'(next_seq[15:0]) - int'(records_valid()) <= held) break;
      if (timeout != 0 && cycle - start >= timeout) begin
        fail($sformatf("%s: %0d codewords still held after %0d cycles", what,
                       int'(next_seq[15:0]) - int'(records_valid()), timeout));
        break;
      end
      wait_cycles(50);
    end
  endtask

  task automatic feed_wait_empty(input longint unsigned timeout);
    longint unsigned start;
    start = cycle;
    while ((feed_q.size() != 0 || u_slot_source.pending() != 0) && cycle - start < timeout)
      @(posedge clk);
    check(feed_q.size() == 0 && u_slot_source.pending() == 0, "slot input not taken in time");
  endtask

  // a model frame, clean (ks_milli 0) or through the Poisson channel
  function automatic top_frame new_frame(input int frame_seed, input int ks_milli,
                                         input int kb_milli, input int mode = MODE_M16,
                                         input int rate = RATE_12);
    int       h;
    top_frame frame;
    h = apz_m_new(mode + 4, rate, NZ_MAX, LLR_W, SM_W, N_OUTER, WIN_LEN);
    check(h >= 0, "model: no context for the build's parameters");
    apz_m_data_random(h, frame_seed);
    apz_m_encode(h);
    if (ks_milli == 0) apz_m_channel_clean(h, PULSE);
    else apz_m_channel(h, frame_seed * 7 + 3, ks_milli, kb_milli, 0, 0);
    frame = new(h, mode, rate, layout(mode, rate));
    return frame;
  endfunction

  function automatic void free_frames(ref top_frame frames[$]);
    foreach (frames[i]) if (frames[i] != null) apz_m_free(frames[i].h);
    frames.delete();
  endfunction

  // marker beats as sent, without noise or erasure
  function automatic void clean_marker(input int h);
    for (int beat = 0; beat < apz_m_marker_beats(h); beat++) begin
      for (int lane = 0; lane < LANES; lane++)
        apz_m_set_rx(h, beat, lane, apz_m_tx_count(h, beat, lane, PULSE), 0);
    end
  endfunction

  function automatic void erase_beats(input int h, input int first, input int last);
    for (int beat = first; beat <= last; beat++) begin
      for (int lane = 0; lane < LANES; lane++)
        apz_m_set_rx(h, beat, lane, apz_m_rx_count(h, beat, lane), 1);
    end
  endfunction

  // user frames into the encoder, and the encoded slot stream checked against the model
  bit              user_frames_sent = 1'b0;
  bit              loopback_on = 1'b0;
  top_frame        tx_expected[$];
  int              tx_beat = 0;
  int              tx_wrong_beats = 0;
  longint unsigned tx_frames_checked = 0;
  longint unsigned tx_beats_seen = 0;

  // the frame's user bytes go to the encoder; without loopback its codeword is expected on o_tx
  function automatic void send_user_frame(input top_frame frame);
    u_data_source.push_bytes(frame.user);
    user_frames_sent = 1'b1;
    if (!loopback_on) tx_expected.push_back(frame);
  endfunction

  task automatic set_ctrl(input bit enable, input bit loopback);
    loopback_on = loopback;
    reg_write(REG_CTRL, (enable ? CTRL_ENABLE : 32'h0) | (loopback ? CTRL_LOOPBACK : 32'h0));
  endtask

  task automatic set_encoder(input int mode, input int rate, input bit enable = 1'b1,
                             input int pulse = PULSE);
    reg_write(REG_ENC_CTRL, 32'((pulse << 12) | (rate << 8) | (mode << 4) | int'(enable)));
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      u_tx_sink.clear();
    end
    while (u_tx_sink.available() != 0) begin
      logic [BEAT_W:0] beat;
      bit              wrong;
      beat = u_tx_sink.pop();
      tx_beats_seen++;
      if (tx_expected.size() == 0) begin
        fail("tx: beat without a user frame sent");
        continue;
      end
      wrong = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (get_lane(beat[BEAT_W-1:0], lane) !=
            apz_m_tx_count(tx_expected[0].h, tx_beat, lane, PULSE))
          wrong = 1'b1;
      end
      if (beat[BEAT_W] != (tx_beat == tx_expected[0].shape.frame_beats - 1)) wrong = 1'b1;
      if (wrong) begin
        if (tx_wrong_beats < 4)
          $display("tx: beat %0d of the frame differs from the model: 0x%016h last %0b", tx_beat,
                   beat[BEAT_W-1:0], beat[BEAT_W]);
        tx_wrong_beats++;
      end
      tx_beat++;
      if (tx_beat == tx_expected[0].shape.frame_beats) begin
        check_eq(tx_wrong_beats, 0, $sformatf("tx: frame %0d, beats differing from the model",
                                              tx_frames_checked));
        tx_frames_checked++;
        tx_wrong_beats = 0;
        tx_beat = 0;
        void'(tx_expected.pop_front());
      end
    end
  end
