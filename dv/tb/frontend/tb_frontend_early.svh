// marker pulse lanes of a frame as the model transmits them (M = 16, one symbol a beat)
function automatic void marker_lanes(input int h, output int lane_of[32]);
  for (int j = 0; j < 32; j++) begin
    lane_of[j] = -1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (apz_m_rx_count(h, j, lane) != 0) lane_of[j] = lane;
    end
  end
endfunction

// a copy of the marker that starts at beat `at` of frame beat numbering, at M = 16
function automatic void plant_copy(input int h, input int lane_of[32], input int at);
  for (int j = 0; j < 32; j++) apz_m_set_rx(h, at + j, lane_of[j], 2, 0);
endfunction

// An early slip of `early` beats in LOCK at M = 16: the beats from the middle of frame 2's codeword
// on are taken out, so frame 3's marker comes `early` beats ahead of the expected position. From
// the marker length on its hit comes while frame 2's codeword fills, which then fills on at the
// old position, and the miss at the expected position enters VERIFY at the kept hit with one loss,
// whatever LOSS_COUNT. A shorter slip puts the hit between two codewords, where it enters VERIFY
// at once. With `copy` a copy of the marker 1,000 beats into frame 2's codeword comes first, which
// LOCK keeps and then gives up for the later hit.
task automatic run_early_slip(input int seed, input int early, input int loss_count,
                              input bit copy);
  int h;
  int f[6];
  int period;
  int marker;
  int cw;
  int at;
  int copy_at;
  int kept_hit;
  int expected;
  int want_lock;
  int figure;
  int lane_of[32];
  int starts[$];
  int want[$];
  bit kept;
  beat_num_t want_beat[6];
  string name;
  period = 3812;
  marker = 32;
  cw = period - marker;
  at = marker + cw / 2;
  copy_at = 2 * period + marker + 1000;
  kept = early >= marker;
  name = $sformatf("early slip of %0d beats, LOSS_COUNT %0d", early, loss_count);
  if (copy) name = {name, ", a copy in the codeword before it"};

  for (int i = 0; i < 6; i++) begin
    h = new_handle(4, seed * 4900 + early * 10 + i);
    apz_m_channel_clean(h, 2);
    marker_lanes(h, lane_of);
    if (copy && i == 2) plant_copy(h, lane_of, copy_at - 2 * period);
    f[i] = add_frame(h, 4);
  end

  reset_dut(MODE_M16);
  set_thresholds();
  cfg_loss_count = LOSS_W'(loss_count);
  marker_log.delete();
  gap_pct = 10;
  append_frame(f[0], 0, period - 1);
  append_frame(f[1], 0, period - 1);
  append_frame(f[2], 0, at - 1);
  append_frame(f[2], at + early, period - 1);
  for (int i = 3; i < 6; i++) append_frame(f[i], 0, period - 1);

  // stream indices of the end of frame 3's marker and of the expected position
  kept_hit = 3 * period - early + marker - 1;
  expected = 3 * period + marker - 1;

  // the input: the markers (and the copy) reach ACQ_THR, the expected position misses LOCK_THR,
  // and the frame position of frame 3's hit at the old timing lies in the codeword or behind it
  for (int i = 0; i < 3; i++) want.push_back(i * period);
  for (int i = 3; i < 6; i++) want.push_back(i * period - early);
  if (copy) want.push_back(copy_at);
  want.sort();
  stream_acq_hits(0, MODE_M16, starts);
  check(starts == want, $sformatf("input, %s: %0d acquisition hits, expected %0d", name,
                                  starts.size(), want.size()));
  check(stream_hits(expected - marker + 1, MODE_M16) < int'(cfg_lock_thr[MODE_M16]), $sformatf(
        "input, %s: the expected position reaches LOCK_THR", name));
  check(kept == ((kept_hit - marker + 1) % period <= cw), $sformatf(
        "input, %s: frame 3's hit at frame position %0d", name, (kept_hit - marker + 1) % period));

  // frame 2's codeword fills at the old position across the slip, and frame 3's is taken only
  // when its marker is acted on between codewords
  expect_frame(f[0]);
  expect_frame(f[1]);
  expect_unchecked();
  if (!kept) expect_frame(f[3]);
  expect_frame(f[4]);
  expect_frame(f[5]);
  finish_stream(name);

  check(state_trace() == "SVLVL", $sformatf("%s: sync states %s, expected SVLVL", name,
                                            state_trace()));
  check(n_lock == 2 && n_loss == 1, $sformatf("%s: %0d locks and %0d losses, expected 2 and 1",
                                              name, n_lock, n_loss));
  check(loss_beat == expected, $sformatf("%s: loss counted at beat %0d, expected %0d", name,
                                         loss_beat, expected));
  want_lock = kept_hit + period;
  check(lock_beat == want_lock, $sformatf("%s: lock at beat %0d, expected %0d", name, lock_beat,
                                          want_lock));
  check(verify_takes == 0, $sformatf("%s: %0d descriptor takes in VERIFY", name, verify_takes));
  check(n_drop_cw == 0, $sformatf("%s: %0d codewords dropped", name, n_drop_cw));

  // MARKER_BEAT takes every marker in order and never the copy. A kept marker is written with
  // VERIFY in the cycle of the loss, and one acted on at once at its hit.
  for (int i = 0; i < 3; i++) want_beat[i] = beat_num_base + beat_num_t'(i * period);
  for (int i = 3; i < 6; i++) want_beat[i] = beat_num_base + beat_num_t'(i * period - early);
  check(marker_log.size() == 6, $sformatf("%s: %0d marker beat changes, expected 6", name,
                                          marker_log.size()));
  if (marker_log.size() == 6) begin
    foreach (want_beat[i]) begin
      check(marker_log[i].valid && marker_log[i].beat == want_beat[i], $sformatf(
            "%s: marker change %0d reads %0b %h, expected 1 %h", name, i, marker_log[i].valid,
            marker_log[i].beat, want_beat[i]));
    end
    check(marker_log[3].state_before == SYNC_LOCK && marker_log[3].state_after == SYNC_VERIFY,
          $sformatf("%s: frame 3's marker beat written with sync going from %s to %s", name,
                    state_text(marker_log[3].state_before), state_text(marker_log[3].state_after)));
    if (kept) begin
      check(marker_log[3].cycle == loss_cycle, $sformatf(
            "%s: frame 3's marker beat written in cycle %0d, the loss in cycle %0d", name,
            marker_log[3].cycle, loss_cycle));
    end else begin
      check(marker_log[3].cycle < loss_cycle, $sformatf(
            "%s: frame 3's marker beat written in cycle %0d, not ahead of the loss in cycle %0d",
            name, marker_log[3].cycle, loss_cycle));
    end
    check(marker_log[4].state_before == SYNC_VERIFY && marker_log[4].state_after == SYNC_LOCK,
          $sformatf("%s: frame 4's marker beat not written with LOCK", name));
  end

  // lock-regain time from the first beat of frame 3's marker, the first whole marker after the slip
  figure = lock_beat + 1 - (3 * period - early);
  check(figure <= 2 * period, $sformatf("%s: lock %0d beats after the first whole marker", name,
                                        figure));
  $display("%s: sync states %s, loss at beat %0d, lock %0d beats (%.3f frame periods) after the first whole marker",
           name, state_trace(), loss_beat, figure, real'(figure) / real'(period));
endtask

// Copies of the marker inside frame 2's codeword while LOCK holds and every marker is in place:
// one 1,000 beats in, one ending on the codeword's last beat together with the first, or one
// ending on the codeword's first beat. LOCK keeps each and drops it at frame 3's marker, so sync,
// the codewords and MARKER_BEAT go on as without the copies.
task automatic run_copy_in_codeword(input int seed, input int variant);
  int h;
  int f[5];
  int period;
  int marker;
  int lane_of[32];
  int copies[$];
  int starts[$];
  int want[$];
  string name;
  period = 3812;
  marker = 32;
  case (variant)
    0: begin
      name   = "copy 1,000 beats into a codeword in LOCK";
      copies = '{marker + 1000};
    end
    1: begin
      name   = "copies 1,000 beats into a codeword and on its last beat in LOCK";
      copies = '{marker + 1000, period - marker};
    end
    default: begin
      name   = "copy on a codeword's first beat in LOCK";
      copies = '{1};
    end
  endcase

  for (int i = 0; i < 5; i++) begin
    h = new_handle(4, seed * 5100 + variant * 10 + i);
    apz_m_channel_clean(h, 2);
    marker_lanes(h, lane_of);
    if (i == 2) foreach (copies[c]) plant_copy(h, lane_of, copies[c]);
    f[i] = add_frame(h, 4);
  end

  reset_dut(MODE_M16);
  set_thresholds();
  cfg_loss_count = LOSS_W'(3);
  marker_log.delete();
  gap_pct = 10;
  foreach (f[i]) begin
    append_frame(f[i], 0, period - 1);
    expect_frame(f[i]);
  end

  // the input: the markers and the copies reach ACQ_THR, nothing else does
  for (int i = 0; i < 5; i++) want.push_back(i * period);
  foreach (copies[c]) want.push_back(2 * period + copies[c]);
  want.sort();
  stream_acq_hits(0, MODE_M16, starts);
  check(starts == want, $sformatf("input, %s: %0d acquisition hits, expected %0d", name,
                                  starts.size(), want.size()));
  finish_stream(name);

  check(state_trace() == "SVL", $sformatf("%s: sync states %s, expected SVL", name, state_trace()));
  check(n_lock == 1 && n_loss == 0, $sformatf("%s: %0d locks and %0d losses, expected 1 and 0",
                                              name, n_lock, n_loss));
  check(first_lock_beat == period + marker - 1, $sformatf(
        "%s: lock at beat %0d, expected %0d", name, first_lock_beat, period + marker - 1));
  check(n_drop_cw == 0, $sformatf("%s: %0d codewords dropped", name, n_drop_cw));
  check(marker_log.size() == 5, $sformatf("%s: %0d marker beat changes, expected 5", name,
                                          marker_log.size()));
  foreach (marker_log[i]) begin
    check(marker_log[i].beat == beat_num_base + beat_num_t'(i * period), $sformatf(
          "%s: marker change %0d reads %h, expected %h", name, i, marker_log[i].beat,
          beat_num_base + beat_num_t'(i * period)));
  end
  $display("%s: sync states %s, %0d codewords, %0d marker beat changes", name, state_trace(),
           n_accepted, marker_log.size());
endtask

task automatic test_early_slip(input int seed);
  run_early_slip(seed, 32, 3, 1'b0);
  run_early_slip(seed, 33, 3, 1'b0);
  run_early_slip(seed, 32, 1, 1'b0);
  run_early_slip(seed, 33, 1, 1'b0);
  run_early_slip(seed, 33, 3, 1'b1);
  run_early_slip(seed, 5, 3, 1'b1);
  for (int variant = 0; variant < 3; variant++) run_copy_in_codeword(seed, variant);
endtask
