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
