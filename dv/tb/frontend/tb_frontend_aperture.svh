// received slot of one aperture in one symbol, written through the model
function automatic void set_slot_ap(input int h, input int a, input int m_log2, input int k,
                                    input int slot, input int count, input bit erased);
  int beat;
  beat = marker_beats_of(m_log2) + k * (1 << (m_log2 - 4)) + slot / LANES;
  apz_m_set_rx_ap(h, a, beat, slot % LANES, count, int'(erased));
endfunction

function automatic void set_job(input int s0, input int s1, input int s2, input int s3,
                                input int e0, input int e1, input int e2, input int e3);
  job_scale = '{scale_t'(s0), scale_t'(s1), scale_t'(s2), scale_t'(s3)};
  job_erase = '{erase_t'(e0), erase_t'(e1), erase_t'(e2), erase_t'(e3)};
endfunction

// every aperture observes the marker beats, so that a burst cannot hide the first marker
function automatic void observe_marker(input int h, input int m_log2);
  for (int a = 0; a < N_APERTURE_MAX; a++) begin
    for (int b = 0; b < marker_beats_of(m_log2); b++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        apz_m_set_rx_ap(h, a, b, lane, apz_m_rx_count_ap(h, a, b, lane), 0);
      end
    end
  end
endfunction

function automatic int clean_frame_ap(input int m_log2, input int seed);
  int h;
  h = new_handle(m_log2, seed);
  apz_m_ap_enable(h, 4'hf);
  apz_m_channel_clean(h, 3);
  return add_frame(h, m_log2);
endfunction

// four apertures of their own rates, bursts and dead time
function automatic int noisy_frame_ap(input int m_log2, input int seed);
  int h;
  h = new_handle(m_log2, seed);
  apz_m_ap_enable(h, 4'hf);
  apz_m_channel_ap(h, 0, seed, 3000, 40, 2000, 24, 0);
  apz_m_channel_ap(h, 1, seed, 1500, 20, 0, 0, 2);
  apz_m_channel_ap(h, 2, seed, 800, 60, 1000, 40, 1);
  apz_m_channel_ap(h, 3, seed, 2500, 10, 400, 200, 0);
  observe_marker(h, m_log2);
  return add_frame(h, m_log2);
endfunction

// hand-made symbols over four apertures: the example of the specification, slots erased in one
// aperture and fired in another, spans of every aperture, whole-symbol spans, saturation of m
function automatic int special_frame_ap(input int m_log2, input int seed);
  int h;
  int slots;
  int nsyms;
  h = new_handle(m_log2, seed);
  apz_m_ap_enable(h, 4'hf);
  apz_m_channel_clean(h, 3);
  slots = 1 << m_log2;
  nsyms = 15120 / m_log2;
  for (int k = 0; k < nsyms; k++) begin
    int kind;
    kind = k % 8;
    if (kind == 7) continue;
    for (int a = 0; a < N_APERTURE_MAX; a++) begin
      for (int s = 0; s < slots; s++) set_slot_ap(h, a, m_log2, k, s, 0, 1'b0);
    end
    case (kind)
      0: begin
        set_slot_ap(h, 0, m_log2, k, 3, 1, 1'b0);
        set_slot_ap(h, 0, m_log2, k, 11, 1, 1'b0);
        for (int s = 4; s <= 8; s++) set_slot_ap(h, 0, m_log2, k, s, 0, 1'b1);
        for (int s = 12; s <= 15; s++) set_slot_ap(h, 0, m_log2, k, s, 0, 1'b1);
        set_slot_ap(h, 1, m_log2, k, 6, 1, 1'b0);
        set_slot_ap(h, 1, m_log2, k, 11, 2, 1'b0);
        set_slot_ap(h, 1, m_log2, k, 0, 0, 1'b1);
        set_slot_ap(h, 1, m_log2, k, 1, 0, 1'b1);
        for (int s = 0; s < slots; s++) set_slot_ap(h, 2, m_log2, k, s, 5, 1'b1);
        for (int s = 0; s < slots; s++) set_slot_ap(h, 3, m_log2, k, s, 0, 1'b1);
      end
      1: begin
        set_slot_ap(h, 0, m_log2, k, 5, 9, 1'b1);
        set_slot_ap(h, 1, m_log2, k, 5, 3, 1'b0);
        set_slot_ap(h, 0, m_log2, k, 7, 2, 1'b0);
        set_slot_ap(h, 2, m_log2, k, 7, 6, 1'b1);
        set_slot_ap(h, 0, m_log2, k, 9, 4, 1'b1);
        set_slot_ap(h, 3, m_log2, k, 9, 7, 1'b0);
      end
      2: begin
        for (int s = 0; s <= 2; s++) set_slot_ap(h, 0, m_log2, k, s, 0, 1'b1);
        for (int s = slots / 4; s <= slots / 2; s++) set_slot_ap(h, 1, m_log2, k, s, 0, 1'b1);
        set_slot_ap(h, 2, m_log2, k, 1, 0, 1'b1);
        set_slot_ap(h, 2, m_log2, k, slots - 2, 0, 1'b1);
        for (int s = slots - 3; s < slots; s++) set_slot_ap(h, 3, m_log2, k, s, 4, 1'b1);
        set_slot_ap(h, 2, m_log2, k, 5, 2, 1'b0);
        set_slot_ap(h, 3, m_log2, k, 3, 1, 1'b0);
      end
      3: begin
        for (int s = 0; s < slots; s++) set_slot_ap(h, 0, m_log2, k, s, 0, 1'b1);
        set_slot_ap(h, 1, m_log2, k, 0, 0, 1'b1);
        set_slot_ap(h, 1, m_log2, k, slots - 1, 0, 1'b1);
        set_slot_ap(h, 1, m_log2, k, 4, 6, 1'b0);
        for (int s = 0; s < 4; s++) set_slot_ap(h, 2, m_log2, k, s, 0, 1'b1);
        for (int s = slots - 4; s < slots; s++) set_slot_ap(h, 2, m_log2, k, s, 0, 1'b1);
        set_slot_ap(h, 3, m_log2, k, slots - 1, 2, 1'b0);
      end
      4: begin
        set_slot_ap(h, 0, m_log2, k, 2, 15, 1'b0);
        set_slot_ap(h, 2, m_log2, k, 2, 15, 1'b0);
        set_slot_ap(h, 0, m_log2, k, 9, 15, 1'b0);
        set_slot_ap(h, 2, m_log2, k, 9, 15, 1'b0);
        set_slot_ap(h, 1, m_log2, k, 4, 15, 1'b0);
        set_slot_ap(h, 2, m_log2, k, 4, 15, 1'b0);
        for (int a = 0; a < N_APERTURE_MAX; a++) set_slot_ap(h, a, m_log2, k, 12, 15, 1'b0);
      end
      5: begin
        for (int a = 0; a < N_APERTURE_MAX; a++) begin
          for (int s = a; s < slots; s += 4) set_slot_ap(h, a, m_log2, k, s, 1 + (s % 3), 1'b0);
        end
      end
      default: begin
        for (int a = 0; a < N_APERTURE_MAX; a++) begin
          for (int s = 0; s < slots; s++) begin
            set_slot_ap(h, a, m_log2, k, s,
                        ($urandom_range(5) == 0) ? $urandom_range(1, 15) : 0,
                        $urandom_range(14) == 0);
          end
        end
      end
    endcase
  end
  return add_frame(h, m_log2);
endfunction

// the example of the specification (Two bursts in one aperture), at M = 16 with SCALE_0 = 24 and
// SCALE_1 = 16, checks the model's symbol against the values written there
task automatic check_example(input int f);
  sym_t s;
  s = frame_syms[f][0];
  check(s.pairs[0].slot == 11 && s.pairs[0].metric == 56, "example: first pair not (11, 56)");
  check(s.pairs[1].slot == 3 && s.pairs[1].metric == 24, "example: second pair not (3, 24)");
  if (NZ_MAX >= 3) begin
    check(s.pairs[2].slot == 6 && s.pairs[2].metric == 16, "example: third pair not (6, 16)");
  end
  for (int n = 3; n < NZ_MAX; n++) check(s.pairs[n] == '0, "example: unused pair not (0, 0)");
  check(s.overflow == (NZ_MAX < 3), "example: overflow flag");
  check(s.spans[0].valid && s.spans[0].first == 4 && s.spans[0].last == 15,
        "example: span of aperture 0 not 4 to 15");
  check(s.spans[1].valid && s.spans[1].first == 0 && s.spans[1].last == 1,
        "example: span of aperture 1 not 0 to 1");
  check(s.spans[2] == '0 && s.spans[3] == '0, "example: whole-symbol spans kept");
endtask

// the marker pulses come through aperture 3 alone, the others are dark or erased over the marker
function automatic int marker_ap3_frame(input int seed);
  int h;
  h = new_handle(4, seed);
  apz_m_ap_enable(h, 4'hf);
  apz_m_channel_clean(h, 2);
  for (int b = 0; b < apz_m_frame_beats(h); b++) begin
    for (int lane = 0; lane < LANES; lane++) begin
      apz_m_set_rx_ap(h, 3, b, lane, apz_m_rx_count_ap(h, 0, b, lane), 0);
      if (b < marker_beats_of(4)) begin
        apz_m_set_rx_ap(h, 0, b, lane, 0, 0);
        apz_m_set_rx_ap(h, 1, b, lane, 3, 1);
      end
    end
  end
  return add_frame(h, 4);
endfunction

// marks an aperture absent at a range of beats of a cached frame and of its model
function automatic int absent_frame(input int seed, input int enable, input int a,
                                    input int first_beat, input int last_beat);
  int h;
  int f;
  h = new_handle(4, seed);
  apz_m_ap_enable(h, enable);
  apz_m_channel_clean(h, 2);
  for (int b = first_beat; b <= last_beat; b++) begin
    for (int lane = 0; lane < LANES; lane++) apz_m_set_rx_ap(h, a, b, lane, 0, 1);
  end
  f = add_frame(h, 4);
  for (int b = first_beat; b <= last_beat; b++) frame_beats[f][b].absent[a] = 1'b1;
  return f;
endfunction

task automatic test_aperture(input int seed);
  int f[$];
  int nsyms;
  int period;
  int marker;
  int waited;
  set_job(24, 16, 255, 0, 40, 24, 100, 8);

  // Pair metrics and spans of four apertures at every order. The first codeword is clean,
  // because a hit at ACQ_THR in the others would move VERIFY.
  for (int m_log2 = 4; m_log2 <= 7; m_log2++) begin
    f.delete();
    f.push_back(clean_frame_ap(m_log2, seed * 100 + m_log2 * 10 + 3));
    f.push_back(special_frame_ap(m_log2, seed * 100 + m_log2 * 10));
    f.push_back(noisy_frame_ap(m_log2, seed * 100 + m_log2 * 10 + 1));
    f.push_back(special_frame_ap(m_log2, seed * 100 + m_log2 * 10 + 2));
    if (m_log2 == 4) check_example(f[1]);
    nsyms = 15120 / m_log2;
    reset_dut(mode_e'(m_log2 - 4));
    set_thresholds();
    gap_pct = 20;
    foreach (f[i]) begin
      append_frame(f[i], 0, frame_period(f[i]) - 1);
      expect_frame(f[i]);
    end
    check(verify_hits(0, frame_period(f[0]), mode_e'(m_log2 - 4)) == 0, $sformatf(
          "input, aperture M=%0d: acquisition hits while the first codeword waits for VERIFY",
          1 << m_log2));
    finish_stream($sformatf("aperture M=%0d", 1 << m_log2));
    check(rows_checked == f.size() * nsyms / ROW_SYMS, $sformatf(
          "aperture M=%0d: %0d rows read back, expected %0d",
          1 << m_log2,
          rows_checked,
          f.size() * nsyms / ROW_SYMS
          ));
    check(n_drop_cw == 0, $sformatf("aperture M=%0d: %0d codewords dropped", 1 << m_log2,
                                    n_drop_cw));
    check(sym_absent_log.size() == f.size(), "aperture: codeword ends not seen");
    foreach (sym_absent_log[i]) check(sym_absent_log[i] == '0, "aperture: absent without cause");
    $display("aperture M=%0d: %0d codewords of four apertures", 1 << m_log2, f.size());
  end

  // the marker through aperture 3 alone
  f.delete();
  period = 3812;
  marker = 32;
  for (int i = 0; i < 3; i++) f.push_back(marker_ap3_frame(seed * 300 + i));
  reset_dut(MODE_M16);
  set_thresholds();
  gap_pct = 10;
  foreach (f[i]) begin
    append_frame(f[i], 0, period - 1);
    expect_frame(f[i]);
  end
  finish_stream("marker in aperture 3");
  check(n_lock == 1 && first_lock_beat == period + marker - 1, $sformatf(
        "marker in aperture 3: %0d locks, first at beat %0d, expected 1 at %0d",
        n_lock,
        first_lock_beat,
        period + marker - 1
        ));
  check(state_trace() == "SVL", $sformatf("marker in aperture 3: sync states %s", state_trace()));

  // a new job with other scales between two codewords: each codeword takes its own job's scales
  f.delete();
  for (int i = 0; i < 4; i++) begin
    if (i == 2) set_job(7, 200, 33, 90, 40, 24, 100, 8);
    f.push_back(noisy_frame_ap(4, seed * 700 + i));
  end
  set_job(24, 16, 255, 0, 40, 24, 100, 8);
  reset_dut(MODE_M16);
  set_thresholds();
  gap_pct = 0;
  foreach (f[i]) begin
    append_frame(f[i], 0, period - 1);
    expect_frame(f[i]);
  end
  check(verify_hits(0, period, MODE_M16) == 0,
        "input, scales of a new job: acquisition hits while the first codeword waits for VERIFY");
  for (waited = 0; stream_pos < 2 * period + 8 && waited < 4 * period; waited++) @(posedge clk);
  check(stream_pos >= 2 * period + 8, "scales of a new job: stream stalled before the job change");
  desc_valid = 1'b0;
  set_job(7, 200, 33, 90, 40, 24, 100, 8);
  @(posedge clk);
  desc_valid = 1'b1;
  finish_stream("scales of a new job");
  check(n_drop_cw == 0, "scales of a new job: codeword dropped");

  // new jobs between the first beat of a codeword and its commit: the codeword behind the
  // provisional one and a locked one each take the scales of the job that commits them
  f.delete();
  set_job(16, 9, 130, 3, 40, 24, 100, 8);
  f.push_back(noisy_frame_ap(4, seed * 800));
  set_job(20, 250, 5, 61, 38, 20, 90, 12);
  f.push_back(noisy_frame_ap(4, seed * 800 + 1));
  set_job(3, 17, 200, 44, 30, 28, 80, 16);
  for (int i = 2; i < 4; i++) f.push_back(noisy_frame_ap(4, seed * 800 + i));
  set_job(16, 9, 130, 3, 40, 24, 100, 8);
  reset_dut(MODE_M16);
  set_thresholds();
  gap_pct = 0;
  foreach (f[i]) begin
    append_frame(f[i], 0, period - 1);
    expect_frame(f[i]);
  end
  check(verify_hits(0, period, MODE_M16) == 0, {"input, new job before a commit: acquisition ",
                                                "hits while the first codeword waits for VERIFY"});

  // the waits are bounded so that a design that never takes a job fails here, well before the
  // watchdog
  waited = 0;
  do begin
    @(negedge clk);
    waited++;
  end while (!desc_take && waited < 2 * period);
  check(desc_take, $sformatf("new job before a commit: no job taken in %0d cycles", waited));
  new_job(20, 250, 5, 61, 38, 20, 90, 12);
  waited = 0;
  do begin
    @(negedge clk);
    waited++;
  end while (!(drv_valid && stream_pos == 2 * period + marker) && waited < 3 * period);
  check(drv_valid && stream_pos == 2 * period + marker, $sformatf(
        "new job before a commit: beat %0d not offered in %0d cycles",
        2 * period + marker,
        waited
        ));
  new_job(3, 17, 200, 44, 30, 28, 80, 16);
  finish_stream("new job before a commit");
  check(commit_beat.size() == 4 && commit_beat[1] == period + marker + 2 &&
        commit_beat[2] == 2 * period + marker, $sformatf(
        "new job before a commit: %0d takes, the second and third at beats %0d and %0d",
        commit_beat.size(),
        commit_beat[1],
        commit_beat[2]
        ));
  set_job(12, 12, 12, 12, 32, 32, 32, 32);
endtask

// a new job reaches the head in the cycle after the next, one cycle without an accepting job
task automatic new_job(input int s0, input int s1, input int s2, input int s3, input int e0,
                       input int e1, input int e2, input int e3);
  @(negedge clk);
  desc_valid = 1'b0;
  set_job(s0, s1, s2, s3, e0, e1, e2, e3);
  @(negedge clk);
  desc_valid = 1'b1;
endtask

// marker beat changes, each with the sync state shown before and in the cycle it appears
typedef struct {
  longint unsigned cycle;
  bit valid;
  beat_num_t beat;
  sync_state_e state_before;
  sync_state_e state_after;
} marker_change_t;

marker_change_t marker_log[$];
logic marker_valid_q = 1'b0;
beat_num_t marker_beat_q = '0;
sync_state_e sync_state_q = SYNC_SEARCH;

// a restart pulse in the cycle in which the stream shows the beat restart_index
bit restart_arm = 1'b0;
int restart_index = 0;
longint unsigned restart_cycle = 0;
longint unsigned search_cycle = 0;
longint unsigned lost_cycle = 0;

assign ap_restart = restart_arm && drv_valid && stream_pos == restart_index;

always @(posedge clk) begin
  marker_valid_q <= marker_valid;
  marker_beat_q  <= marker_beat;
  sync_state_q   <= sync_state;
  if (rst_n && (marker_valid != marker_valid_q || marker_beat != marker_beat_q)) begin
    marker_log.push_back('{cycle, marker_valid, marker_beat, sync_state_q, sync_state});
  end
  if (ap_restart) restart_cycle <= cycle;
  if (rst_n && sync_state == SYNC_SEARCH && sync_state_q != SYNC_SEARCH) search_cycle <= cycle;
  if (fe_lost) lost_cycle <= cycle;
end

task automatic fire_restart(input int index);
  restart_index = index;
  restart_arm   = 1'b1;
  while (!(drv_valid && stream_pos > index)) @(posedge clk);
  restart_arm = 1'b0;
endtask

task automatic test_restart(input int seed);
  int f[$];
  int period;
  int marker;
  int act;
  period = 3812;
  marker = 32;
  set_thresholds();
  cfg_loss_count = LOSS_W'(3);

  // marker beat through acquisition and lock, then a restart while a codeword fills, with
  // aperture 2 absent at some of its beats before the restart
  f.delete();
  f.push_back(absent_frame(seed * 400, 4'h5, 2, 10, 20));
  f.push_back(absent_frame(seed * 400 + 1, 4'h5, 2, 500, 510));
  for (int i = 2; i < 5; i++) f.push_back(absent_frame(seed * 400 + i, 4'h5, 2, 3000, 3000));
  reset_dut(MODE_M16);
  marker_log.delete();
  gap_pct = 0;
  foreach (f[i]) append_frame(f[i], 0, period - 1);
  expect_frame(f[0]);
  expect_lost();
  for (int i = 2; i < 5; i++) expect_frame(f[i]);
  fire_restart(period + 1000);
  finish_stream("restart");

  act = int'(restart_cycle) + COMBINE_LAT + 1;
  check(int'(search_cycle) == act + 1, $sformatf(
        "restart in cycle %0d: SEARCH from cycle %0d, expected %0d",
        restart_cycle,
        search_cycle,
        act + 1
        ));
  check(int'(lost_cycle) == act + 1, $sformatf(
        "restart: filling codeword lost in cycle %0d, expected %0d", lost_cycle, act + 1));
  check(state_trace() == "SVLSVL", $sformatf("restart: sync states %s, expected SVLSVL",
                                             state_trace()));
  check(lost_absent_log.size() == 1 && lost_absent_log[0] == 4'h4, "restart: absent of the lost codeword");
  check(sym_absent_log.size() == 4 && sym_absent_log[0] == '0 && sym_absent_log[1] == 4'h4 &&
        sym_absent_log[2] == 4'h4 && sym_absent_log[3] == 4'h4, $sformatf(
        "restart: absent masks of %0d codewords", sym_absent_log.size()));

  // expected marker beats: acquisition, lock, the hit before the restart, the clear in the
  // cycle after the act, then the new acquisition and lock
  check(marker_log.size() == 6, $sformatf("restart: %0d marker beat changes, expected 6",
                                          marker_log.size()));
  if (marker_log.size() == 6) begin
    beat_num_t want[6];
    bit want_valid[6];
    want = '{beat_num_base, beat_num_base + beat_num_t'(period), '0,
             beat_num_base + beat_num_t'(2 * period), beat_num_base + beat_num_t'(3 * period),
             beat_num_base + beat_num_t'(4 * period)};
    want_valid = '{1'b1, 1'b1, 1'b0, 1'b1, 1'b1, 1'b1};
    foreach (want[i]) begin
      check(marker_log[i].valid == want_valid[i] && marker_log[i].beat == want[i], $sformatf(
            "restart: marker change %0d reads %0b %h, expected %0b %h",
            i,
            marker_log[i].valid,
            marker_log[i].beat,
            want_valid[i],
            want[i]
            ));
    end
    check(marker_log[0].state_before == SYNC_SEARCH && marker_log[0].state_after == SYNC_VERIFY,
          "restart: first marker beat not written with VERIFY");
    check(marker_log[1].state_before == SYNC_VERIFY && marker_log[1].state_after == SYNC_LOCK,
          "restart: second marker beat not written with LOCK");
    check(int'(marker_log[2].cycle) == act + 1, "restart: marker beat not cleared behind the act");
    check(marker_log[3].state_after == SYNC_VERIFY && marker_log[4].state_after == SYNC_LOCK,
          "restart: marker beats after the restart not written with the sync state");
  end
  $display("restart: act %0d cycles after the pulse, %0d marker beat changes", act -
           int'(restart_cycle), marker_log.size());

  // a restart whose act meets the hit of a marker: the restart wins
  f.delete();
  for (int i = 0; i < 5; i++) f.push_back(clean_frame(4, seed * 500 + i, 2));
  reset_dut(MODE_M16);
  marker_log.delete();
  gap_pct = 0;
  foreach (f[i]) append_frame(f[i], 0, period - 1);
  expect_frame(f[0]);
  expect_frame(f[1]);
  expect_frame(f[3]);
  expect_frame(f[4]);
  fire_restart(2 * period + marker - 1 - 2);
  finish_stream("restart on a hit");
  check(state_trace() == "SVLSVL", $sformatf("restart on a hit: sync states %s, expected SVLSVL",
                                             state_trace()));
  check(marker_log.size() == 5 && marker_log[2].valid == 1'b0 &&
        marker_log[3].beat == beat_num_base + beat_num_t'(3 * period), $sformatf(
        "restart on a hit: %0d marker beat changes", marker_log.size()));

  // in loopback a restart leaves sync and the codewords as they are
  f.delete();
  for (int i = 0; i < 4; i++) f.push_back(clean_frame(4, seed * 600 + i, 1));
  reset_dut(MODE_M16);
  marker_log.delete();
  cfg_loopback = 1'b1;
  src_lb = 1'b1;
  gap_pct = 5;
  foreach (f[i]) begin
    append_frame(f[i], 0, period - 1);
    expect_frame(f[i]);
  end
  while (stream_pos < 2 * period + 1000) @(posedge clk);
  restart_index = stream_pos + 1;
  restart_arm   = 1'b1;
  while (!(lb_tvalid && lb_tready && stream_pos > restart_index)) @(posedge clk);
  restart_arm = 1'b0;
  finish_stream("restart in loopback");
  check(state_trace() == "SVL", $sformatf("restart in loopback: sync states %s, expected SVL",
                                          state_trace()));
  check(marker_log.size() == 0, "restart in loopback: marker beat written");
  cfg_loopback = 1'b0;
  src_lb = 1'b0;
endtask
