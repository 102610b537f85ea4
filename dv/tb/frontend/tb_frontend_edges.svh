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
