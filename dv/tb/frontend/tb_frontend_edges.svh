// the job stops accepting while the provisional codeword is still filling: the codeword is
// discarded without a record and frees its buffer, which the three codewords after the verifying
// marker need while the controller takes none
task automatic test_provisional_fill(input int seed);
  int f[$];
  int period;
  period = 3812;
  set_thresholds();
  cfg_loss_count = LOSS_W'(3);

  for (int i = 0; i < 4; i++) f.push_back(clean_frame(4, seed * 2900 + i, 2));
  reset_dut(MODE_M16);
  gap_pct   = 10;
  ctl_stall = 1'b1;
  foreach (f[i]) append_frame(f[i], 0, period - 1);
  for (int i = 1; i < 4; i++) expect_frame(f[i]);
  while (stream_pos < period / 2) @(posedge clk);
  desc_valid = 1'b0;
  repeat (3) @(posedge clk);
  desc_valid = 1'b1;

  while (stream_pos < stream_q.size()) @(posedge clk);
  repeat (64) @(posedge clk);
  check(n_drop_cw == 0, "job end while filling: the discarded codeword kept its buffer");
  ctl_stall = 1'b0;
  finish_stream("job end while the provisional codeword fills");
  check(n_lock == 1 && n_loss == 0, $sformatf("job end while filling: %0d locks, %0d losses",
                                              n_lock, n_loss));
endtask

// a late slip of `slip` beats while two codewords hold their buffers: the codeword that FLYWHEEL
// starts at the old position ends sync-lost at the hit, and its buffer must take the first beat
// of the provisional codeword in the next cycle, so frame 2 is decoded and frame 3 is dropped.
// The two codewords are read and kept as two decodes keep them, or with `waiting` never taken,
// so that four codewords wait in the channel store.
task automatic run_slip_lost_buffer(input int seed, input int slip, input int gaps,
                                    input bit waiting);
  int f[5];
  int period;
  string name;
  period = 3812;
  name = $sformatf("late slip of %0d beats with two buffers %s, %0d%% gaps", slip,
                   waiting ? "waiting" : "held", gaps);
  for (int i = 0; i < 5; i++) f[i] = clean_frame(4, seed * 5300 + slip * 10 + i, 2);
  reset_dut(MODE_M16);
  set_thresholds();
  cfg_loss_count = LOSS_W'(3);
  gap_pct   = gaps;
  ctl_keep  = !waiting;
  ctl_stall = waiting;

  append_frame(f[0], 0, period - 1);
  append_frame(f[1], 0, period - 1);
  append_beats(slip, '0);
  for (int i = 2; i < 5; i++) append_frame(f[i], 0, period - 1);
  expect_frame(f[0]);
  expect_frame(f[1]);
  expect_lost();
  expect_frame(f[2]);
  expect_frame(f[4]);

  // the provisional codeword of frame 2 takes the buffer, and the codeword of frame 3 finds none
  while (stream_pos < 3 * period + slip) @(posedge clk);
  check(n_drop_cw == 0, $sformatf("%s: provisional codeword of frame 2 dropped", name));

  // the buffers come back once the codeword of frame 3 has been dropped
  while (stream_pos < 3 * period + slip + 200) @(posedge clk);
  check(n_drop_cw == 1, $sformatf("%s: %0d codewords dropped by the codeword of frame 3, expected 1",
                                  name, n_drop_cw));
  ctl_keep  = 1'b0;
  ctl_stall = 1'b0;
  finish_stream(name);

  check(state_trace() == "SVLFVL", $sformatf("%s: sync states %s, expected SVLFVL", name,
                                             state_trace()));
  check(n_drop_cw == 1 && n_drop_beat == 3780, $sformatf(
        "%s: %0d codewords and %0d beats dropped, expected 1 and 3780", name, n_drop_cw,
        n_drop_beat));
  check(n_lock == 2 && n_loss == 1, $sformatf("%s: %0d locks and %0d losses, expected 2 and 1",
                                              name, n_lock, n_loss));
endtask

// Acquisition-level copies of the marker while the first codeword waits for VERIFY, on five
// clean M = 16 frames. Variant 0 places one copy 1,000 beats into frame 0's codeword, variant 1
// two copies 3 beats apart there, and variant 2 one copy 5 beats ahead of frame 1's marker, over
// the end of frame 0's codeword. The first copy moves VERIFY and discards frame 0's codeword, a
// second copy comes while the old check beat is pending and does not move it, and frame 1's
// marker at the old check beat then locks the old position, so lock comes when it would without
// the copies and frame 1's codeword is the first one accepted. With `stall` the controller takes
// no codeword, so the buffers of the discarded codewords must come back at once for frames 1 to
// 3 to be stored, and frame 4 is dropped.
task automatic run_verify_move(input int seed, input int variant, input bit stall);
  int h;
  int f[5];
  int period;
  int marker;
  int lane_of[32];
  int copies[$];
  int want[$];
  int starts[$];
  string name;
  period = 3812;
  marker = 32;
  case (variant)
    0: begin
      name   = "VERIFY moved by a copy in the codeword";
      copies = '{marker + 1000};
    end
    1: begin
      name   = "VERIFY moved by two copies 3 beats apart";
      copies = '{marker + 1000, marker + 1003};
    end
    default: begin
      name   = "VERIFY moved by a copy 5 beats ahead of the next marker";
      copies = '{period - 5};
    end
  endcase
  if (stall) name = {name, ", no codeword taken"};

  for (int i = 0; i < 5; i++) begin
    h = new_handle(4, seed * 4700 + variant * 10 + i);
    apz_m_channel_clean(h, 2);
    for (int j = 0; j < marker; j++) begin
      lane_of[j] = -1;
      for (int lane = 0; lane < LANES; lane++) begin
        if (apz_m_rx_count(h, j, lane) != 0) lane_of[j] = lane;
      end
    end

    // a copy past the end of frame 0 goes on in frame 1's marker
    foreach (copies[c]) begin
      for (int j = 0; j < marker; j++) begin
        int at;
        at = copies[c] + j - i * period;
        if (at >= 0 && at < period) apz_m_set_rx(h, at, lane_of[j], 2, 0);
      end
    end
    f[i] = add_frame(h, 4);
  end

  reset_dut(MODE_M16);
  set_thresholds();
  cfg_loss_count = LOSS_W'(3);
  gap_pct   = 10;
  ctl_stall = stall;
  foreach (f[i]) append_frame(f[i], 0, period - 1);

  // the input: the five markers and the copies reach ACQ_THR, nothing else does
  for (int i = 0; i < 5; i++) want.push_back(i * period);
  foreach (copies[c]) want.push_back(copies[c]);
  want.sort();
  stream_acq_hits(0, MODE_M16, starts);
  check(starts == want, $sformatf("input, %s: %0d acquisition hits, expected %0d", name,
                                  starts.size(), want.size()));

  for (int i = 1; i < (stall ? 4 : 5); i++) expect_frame(f[i]);
  if (stall) begin
    while (stream_pos < stream_q.size()) @(posedge clk);
    repeat (64) @(posedge clk);
    ctl_stall = 1'b0;
  end
  finish_stream(name);

  check(state_trace() == "SVL", $sformatf("%s: sync states %s, expected SVL", name,
                                          state_trace()));
  check(n_lock == 1 && n_loss == 0, $sformatf("%s: %0d locks and %0d losses, expected 1 and 0",
                                              name, n_lock, n_loss));
  check(first_lock_beat == period + marker - 1, $sformatf(
        "%s: lock at beat %0d, expected %0d", name, first_lock_beat, period + marker - 1));
  check(n_drop_cw == (stall ? 1 : 0) && n_drop_beat == (stall ? 3780 : 0), $sformatf(
        "%s: %0d codewords and %0d beats dropped", name, n_drop_cw, n_drop_beat));
  $display("%s: sync states %s, lock at beat %0d, %0d codewords dropped", name, state_trace(),
           first_lock_beat, n_drop_cw);
endtask

task automatic test_verify_move(input int seed);
  for (int variant = 0; variant < 3; variant++) begin
    run_verify_move(seed, variant, 1'b0);
    run_verify_move(seed, variant, 1'b1);
  end
endtask

// A discard while three accepted codewords wait and the next first beat follows within the
// compressor's latency. Frames 0 and 1 are stored, a late slip ends the FLYWHEEL codeword at the
// old position sync-lost, and frame 2's provisional codeword takes the third buffer, while the
// controller takes no codeword. Frame 3's marker then comes `shift` beats early (variant 0, VERIFY
// moves), `shift` beats late (variant 1, VERIFY misses and SEARCH finds it), or on time with the
// job's descriptor withdrawn for two cycles just before it (variant 2). The discard of frame 2's
// codeword leaves three accepted codewords and a free buffer, so frame 3 is stored, and frame 4 is
// dropped because four codewords wait.
task automatic run_discard_room(input int seed, input int variant, input int shift,
                                input int gaps);
  int f[6];
  int period;
  int slip;
  int frame3;
  int frame4;
  string name;
  string want_trace;
  period = 3812;
  slip   = 9;
  case (variant)
    0: name = $sformatf("frame 3's marker %0d beats early", shift);
    1: name = $sformatf("frame 3's marker %0d beats late", shift);
    default: name = "job end ahead of frame 3's marker";
  endcase
  name = $sformatf("discard beside three waiting codewords, %s, %0d%% gaps", name, gaps);
  for (int i = 0; i < 6; i++) begin
    f[i] = clean_frame(4, seed * 5900 + variant * 100 + shift * 10 + i, 2);
  end
  reset_dut(MODE_M16);
  set_thresholds();
  cfg_loss_count = LOSS_W'(3);
  gap_pct   = gaps;
  ctl_stall = 1'b1;

  append_frame(f[0], 0, period - 1);
  append_frame(f[1], 0, period - 1);
  append_beats(slip, '0);
  frame3 = 3 * period + slip;
  case (variant)
    0: begin
      append_frame(f[2], 0, period - 1 - shift);
      frame3 = frame3 - shift;
    end
    1: begin
      append_frame(f[2], 0, period - 1);
      append_beats(shift, '0);
      frame3 = frame3 + shift;
    end
    default: append_frame(f[2], 0, period - 1);
  endcase
  for (int i = 3; i < 6; i++) append_frame(f[i], 0, period - 1);
  frame4 = frame3 + period;
  expect_frame(f[0]);
  expect_frame(f[1]);
  expect_lost();
  expect_frame(f[3]);
  expect_frame(f[5]);

  // the descriptor is withdrawn for two cycles while the ingest takes the last marker beats but
  // one, and is back before the check beat
  if (variant == 2) begin
    while (stream_pos < frame3 + 29) @(posedge clk);
    desc_valid = 1'b0;
    repeat (2) @(posedge clk);
    desc_valid = 1'b1;
  end

  while (stream_pos < frame3 + 32 + 100) @(posedge clk);
  check(n_drop_cw == 0, $sformatf("%s: frame 3 dropped", name));
  while (stream_pos < frame4 + 32 + 100) @(posedge clk);
  check(n_drop_cw == 1, $sformatf("%s: %0d codewords dropped by frame 4, expected 1", name,
                                  n_drop_cw));
  ctl_stall = 1'b0;
  finish_stream(name);

  want_trace = (variant == 1) ? "SVLFVSVL" : "SVLFVL";
  check(state_trace() == want_trace, $sformatf("%s: sync states %s, expected %s", name,
                                               state_trace(), want_trace));
  check(n_drop_cw == 1 && n_drop_beat == 3780, $sformatf(
        "%s: %0d codewords and %0d beats dropped, expected 1 and 3780", name, n_drop_cw,
        n_drop_beat));
  check(n_lock == 2 && n_loss == 1, $sformatf("%s: %0d locks and %0d losses, expected 2 and 1",
                                              name, n_lock, n_loss));
  $display("%s: sync states %s, %0d codewords dropped", name, state_trace(), n_drop_cw);
endtask

task automatic test_discard_room(input int seed);
  for (int shift = 1; shift <= 3; shift++) begin
    run_discard_room(seed, 0, shift, 0);
    run_discard_room(seed, 1, shift, 0);
  end
  run_discard_room(seed, 0, 2, 10);
  run_discard_room(seed, 1, 2, 10);
  run_discard_room(seed, 2, 0, 0);
endtask
