// thresholds of every order at their reset values, from the specification
function automatic void set_thresholds();
  cfg_acq_thr[MODE_M16]   = MARKER_SUM_W'(16);
  cfg_acq_thr[MODE_M32]   = MARKER_SUM_W'(14);
  cfg_acq_thr[MODE_M64]   = MARKER_SUM_W'(12);
  cfg_acq_thr[MODE_M128]  = MARKER_SUM_W'(11);
  cfg_lock_thr[MODE_M16]  = MARKER_SUM_W'(13);
  cfg_lock_thr[MODE_M32]  = MARKER_SUM_W'(10);
  cfg_lock_thr[MODE_M64]  = MARKER_SUM_W'(9);
  cfg_lock_thr[MODE_M128] = MARKER_SUM_W'(8);
endfunction

// received slots of one symbol of a frame, written through the model
function automatic void set_slot(input int h, input int m_log2, input int k, input int slot,
                                 input int count, input bit erased);
  int beat;
  beat = marker_beats_of(m_log2) + k * (1 << (m_log2 - 4)) + slot / LANES;
  apz_m_set_rx(h, beat, slot % LANES, count, int'(erased));
endfunction

function automatic void erase_beats(input int h, input int first_beat, input int last_beat);
  for (int b = first_beat; b <= last_beat; b++) begin
    for (int lane = 0; lane < LANES; lane++) begin
      apz_m_set_rx(h, b, lane, apz_m_rx_count(h, b, lane), 1);
    end
  end
endfunction

// clean marker and a codeword of hand-made symbols: ties, overflow, erasure spans, full counts
function automatic int special_frame(input int m_log2, input int seed);
  int h;
  int slots;
  int nsyms;
  h = new_handle(m_log2, seed);
  apz_m_channel_clean(h, 3);
  slots = 1 << m_log2;
  nsyms = 15120 / m_log2;
  for (int k = 0; k < nsyms; k++) begin
    int kind;
    kind = (k < 128) ? k % 8 : 8 + k % 3;
    if (kind == 10) continue;
    for (int s = 0; s < slots; s++) set_slot(h, m_log2, k, s, 0, 1'b0);
    case (kind)
      0: for (int s = 0; s < NZ_MAX + 3; s++) set_slot(h, m_log2, k, s, 3, 1'b0);
      1: for (int s = 0; s < slots; s++) set_slot(h, m_log2, k, s, 1, 1'b0);
      2: for (int s = 0; s < slots; s++) set_slot(h, m_log2, k, s, $urandom_range(15), 1'b1);
      3: begin
        set_slot(h, m_log2, k, 0, 7, 1'b1);
        set_slot(h, m_log2, k, slots - 1, 7, 1'b1);
        set_slot(h, m_log2, k, 1, 5, 1'b0);
        set_slot(h, m_log2, k, 2, 5, 1'b0);
        set_slot(h, m_log2, k, slots - 2, 5, 1'b0);
      end
      4: begin
        set_slot(h, m_log2, k, slots - 1, 15, 1'b0);
        set_slot(h, m_log2, k, 0, 15, 1'b0);
        for (int s = 1; s <= 3; s++) set_slot(h, m_log2, k, s, 15, 1'b1);
      end
      5: for (int s = 0; s < slots; s++) set_slot(h, m_log2, k, s, s % 15 + 1, 1'b0);
      6:
      for (int n = 0; n < NZ_MAX; n++) begin
        set_slot(h, m_log2, k, $urandom_range(slots - 1), $urandom_range(1, 15), 1'b0);
      end
      7:
      for (int n = 0; n <= NZ_MAX; n++) begin
        set_slot(h, m_log2, k, (n * 37 + k) % slots, $urandom_range(1, 4), 1'b0);
      end
      8:
      for (int s = 0; s < slots; s++) begin
        set_slot(h, m_log2, k, s, ($urandom_range(9) == 0) ? $urandom_range(1, 15) : 0,
                 $urandom_range(19) == 0);
      end
      default: begin
        set_slot(h, m_log2, k, $urandom_range(slots - 1), $urandom_range(1, 15), 1'b0);
        for (int s = slots / 3; s < slots / 3 + 5; s++) set_slot(h, m_log2, k, s, 2, 1'b1);
        for (int s = 2 * slots / 3; s < 2 * slots / 3 + 2; s++) set_slot(h, m_log2, k, s, 0, 1'b1);
      end
    endcase
  end
  return add_frame(h, m_log2);
endfunction

// compressed symbols against the model at every order, over a noisy, bursty channel
task automatic test_pstat(input int seed);
  int f[$];
  int ovf_syms;
  int span_syms;
  int many_syms;
  // the first codeword is clean, because a hit at ACQ_THR in the others would move VERIFY
  for (int m_log2 = 4; m_log2 <= 7; m_log2++) begin
    int nsyms;
    f.delete();
    f.push_back(clean_frame(m_log2, seed * 100 + m_log2 * 10 + 4, 3));
    f.push_back(noisy_frame(m_log2, seed * 100 + m_log2 * 10 + 0, 4000, 100, 3000, 24));
    f.push_back(special_frame(m_log2, seed * 100 + m_log2 * 10 + 1));
    f.push_back(noisy_frame(m_log2, seed * 100 + m_log2 * 10 + 2, 4000, 400, 1000, 40));
    f.push_back(noisy_frame(m_log2, seed * 100 + m_log2 * 10 + 3, 4000, 50, 400, 200));

    // the model's own statistics show what the stream exercises
    ovf_syms = 0;
    span_syms = 0;
    many_syms = 0;
    nsyms = 15120 / m_log2;
    foreach (f[i]) begin
      for (int k = 0; k < nsyms; k++) begin
        if (frame_syms[f[i]][k].overflow) ovf_syms++;
        if (frame_syms[f[i]][k].spans[0].valid) span_syms++;
      end
    end
    many_syms = ovf_syms;

    reset_dut(mode_e'(m_log2 - 4));
    set_thresholds();
    gap_pct = 20;
    foreach (f[i]) begin
      append_frame(f[i], 0, frame_period(f[i]) - 1);
      expect_frame(f[i]);
    end
    check(verify_hits(0, frame_period(f[0]), mode_e'(m_log2 - 4)) == 0, $sformatf(
          "input, pstat M=%0d: acquisition hits while the first codeword waits for VERIFY",
          1 << m_log2));
    finish_stream($sformatf("pstat M=%0d", 1 << m_log2));
    check(rows_checked == f.size() * nsyms / ROW_SYMS, $sformatf(
          "pstat M=%0d: %0d rows read back, expected %0d",
          1 << m_log2,
          rows_checked,
          f.size() * nsyms / ROW_SYMS
          ));
    check(n_drop_cw == 0, $sformatf("pstat M=%0d: %0d codewords dropped", 1 << m_log2, n_drop_cw));
    check(ovf_syms > 0 && span_syms > 0, "pstat stream lacks overflow or erasures");
    $display("pstat M=%0d: %0d codewords, %0d symbols, %0d over NZ_MAX=%0d, %0d with erasures",
             1 << m_log2, f.size(), f.size() * nsyms, many_syms, NZ_MAX, span_syms);
  end
endtask

// acquisition from clean input starting at sampled offsets of a frame: every near_step-th offset
// around the marker and every mid_step-th one inside the codeword
task automatic run_acquisition(input int m_log2, input int seed, input int near_step,
                               input int mid_step, inout int worst_cw, inout real worst_periods);
  int f[3];
  int period;
  int marker;
  int offsets[$];
  for (int i = 0; i < 3; i++) f[i] = clean_frame(m_log2, seed * 1000 + m_log2 * 10 + i, 2);
  set_thresholds();
  period = frame_period(f[0]);
  marker = marker_beats_of(m_log2);
  for (int o = 0; o < period; o++) begin
    if (o <= marker + 1 || o >= period - marker - 1) begin
      if (o % near_step == 0 || o <= 2 || o == marker - 1 || o == marker ||
            o == marker + 1 || o >= period - 2) begin
        offsets.push_back(o);
      end
    end else if ((o - marker - 2) % mid_step == 0) begin
      offsets.push_back(o);
    end
  end
  foreach (offsets[i]) begin
    int o;
    int first;
    int want_lock;
    int complete;
    o = offsets[i];
    reset_dut(mode_e'(m_log2 - 4));
    gap_pct = 0;

    // the stream stops just after the marker that declares lock, the codeword behind it stays open
    first   = (o == 0) ? 0 : 1;
    append_frame(f[0], o, period - 1);
    append_frame(f[1], 0, period - 1);
    if (first == 1) append_frame(f[2], 0, marker + 15);
    else append_frame(f[2], 0, 15);
    for (int k = first; k < 2; k++) expect_frame(f[k]);
    finish_stream($sformatf("acquisition M=%0d offset %0d", 1 << m_log2, o));

    // stream index of the marker end where lock is declared
    want_lock = (first + 1) * period - o + marker - 1;
    check(first_lock_beat == want_lock, $sformatf(
          "acquisition M=%0d offset %0d: lock at beat %0d, expected %0d",
          1 << m_log2,
          o,
          first_lock_beat,
          want_lock
          ));

    // complete codewords of clean input that had arrived when lock was declared
    complete = 0;
    for (int k = 0; k < 3; k++) begin
      int cw_first;
      int cw_last;
      cw_first = k * period - o + marker;
      cw_last  = (k + 1) * period - o - 1;
      if (cw_first >= 0 && cw_last <= first_lock_beat) complete++;
    end
    if (complete > worst_cw) worst_cw = complete;
    if (real'(first_lock_beat + 1) / real'(period) > worst_periods) begin
      worst_periods = real'(first_lock_beat + 1) / real'(period);
    end
  end
  $display(
      "acquisition M=%0d: %0d of %0d start offsets tried (every %0d near the marker, every %0d in the codeword)",
      1 << m_log2, offsets.size(), period, near_step, mid_step);
endtask

task automatic test_acquisition(input int seed);
  int  worst_cw;
  real worst_periods;
  worst_cw = 0;
  worst_periods = 0.0;
  if ($test$plusargs("every_offset")) begin
    run_acquisition(4, seed, 1, 1, worst_cw, worst_periods);
  end else begin
    run_acquisition(4, seed, 1, 61, worst_cw, worst_periods);
    run_acquisition(5, seed, 2, 401, worst_cw, worst_periods);
    run_acquisition(6, seed, 8, 1601, worst_cw, worst_periods);
    run_acquisition(7, seed, 16, 3001, worst_cw, worst_periods);
  end
  $display(
      "lock from clean input: at most %0d complete codewords before lock (target 2), %.3f frame periods",
      worst_cw, worst_periods);
  check(worst_cw <= 2, "lock needs more than two codewords of clean input");
endtask

// sync under bursts, loss, slips and re-acquisition while a codeword fills
task automatic test_sync(input int seed);
  int f[$];
  int h;
  int period;
  int marker;
  int want_lock;
  int clean_start;
  int complete;
  bit seen;
  period = 3812;
  marker = 32;
  set_thresholds();
  cfg_loss_count = LOSS_W'(3);

  // marker hit by an erasure burst: the flywheel holds lock and the codeword is kept
  f.delete();
  for (int i = 0; i < 6; i++) begin
    h = new_handle(4, seed * 2000 + i);
    apz_m_channel_clean(h, 2);
    if (i == 3) erase_beats(h, 0, marker - 1);
    if (i == 4) erase_beats(h, marker - 8, marker + 99);
    f.push_back(add_frame(h, 4));
  end
  reset_dut(MODE_M16);
  gap_pct = 10;
  foreach (f[i]) begin
    append_frame(f[i], 0, period - 1);
    expect_frame(f[i]);
  end
  wait_state(SYNC_FLYWHEEL, 6 * period, seen);
  check(seen, "erased marker: no flywheel");
  wait_state(SYNC_LOCK, 2 * period, seen);
  check(seen, "erased marker: lock not resumed");
  finish_stream("erased marker");
  check(n_lock == 1 && n_loss == 0, $sformatf("erased marker: %0d locks, %0d losses", n_lock, n_loss
        ));

  // a first hit that fails verification: the provisional codeword leaves no record and frees
  // its buffer, which the three codewords held afterwards need
  f.delete();
  for (int i = 0; i < 5; i++) begin
    h = new_handle(4, seed * 2500 + i);
    apz_m_channel_clean(h, 2);
    if (i == 1) erase_beats(h, 0, marker - 1);
    f.push_back(add_frame(h, 4));
  end
  reset_dut(MODE_M16);
  gap_pct   = 10;
  ctl_stall = 1'b1;
  foreach (f[i]) append_frame(f[i], 0, period - 1);
  for (int i = 2; i < 5; i++) expect_frame(f[i]);
  while (stream_pos < stream_q.size()) @(posedge clk);
  repeat (64) @(posedge clk);
  check(n_drop_cw == 0, "failed verification: the provisional buffer was not freed");
  ctl_stall = 1'b0;
  finish_stream("failed verification");
  check(n_lock == 1, $sformatf("failed verification: %0d locks", n_lock));

  // the job stops accepting while the provisional codeword waits: it is discarded, and the
  // codewords after the verifying marker are accepted under the next job
  f.delete();
  for (int i = 0; i < 4; i++) f.push_back(clean_frame(4, seed * 2700 + i, 2));
  reset_dut(MODE_M16);
  gap_pct = 10;
  foreach (f[i]) append_frame(f[i], 0, period - 1);
  for (int i = 1; i < 4; i++) expect_frame(f[i]);
  while (stream_pos < period + 8) @(posedge clk);
  desc_valid = 1'b0;
  repeat (3) @(posedge clk);
  desc_valid = 1'b1;
  finish_stream("job end while verifying");
  check(n_lock == 1, $sformatf("job end while verifying: %0d locks", n_lock));

  // long burst: loss after exactly LOSS_COUNT misses, then lock regained on clean input
  for (int variant = 0; variant < 2; variant++) begin
    f.delete();
    for (int i = 0; i < 10; i++) begin
      h = new_handle(4, seed * 3000 + variant * 100 + i);
      apz_m_channel_clean(h, 2);
      if (i >= 3 && i <= 5) erase_beats(h, 0, period - 1);
      // 17 erased marker symbols leave 15, below the acquisition threshold of 16
      if (i == 6 && variant == 1) erase_beats(h, 0, 16);
      f.push_back(add_frame(h, 4));
    end
    reset_dut(MODE_M16);
    gap_pct = 10;
    foreach (f[i]) append_frame(f[i], 0, period - 1);
    for (int i = 0; i < 5; i++) expect_frame(f[i]);
    for (int i = 6 + variant; i < 10; i++) expect_frame(f[i]);
    finish_stream("long burst");
    check(n_loss == 1 && n_lock == 2, $sformatf("long burst: %0d losses, %0d locks", n_loss, n_lock
          ));
    clean_start = 6 * period + ((variant == 1) ? 17 : 0);
    want_lock   = (8 + variant) * period - period + marker - 1;
    check(lock_beat == want_lock, $sformatf(
          "long burst: lock regained at beat %0d, expected %0d", lock_beat, want_lock));
    complete = 0;
    for (int k = 6; k < 10; k++) begin
      if (k * period + marker >= clean_start && (k + 1) * period - 1 <= lock_beat) complete++;
    end
    if (variant == 0) begin
      $display("lock regained after a long burst: %0d complete codewords of clean input (target 2)",
               complete);
    end else begin
      $display(
          "lock regained after a long burst ending inside a marker: %0d complete codewords of clean input (target 2)",
          complete);
    end
    check(complete <= 2, "lock regained later than two codewords of clean input");
  end

  // one-beat slip after a burst, a beat lost and a beat inserted
  for (int variant = 0; variant < 2; variant++) begin
    f.delete();
    for (int i = 0; i < 8; i++) begin
      h = new_handle(4, seed * 4000 + variant * 100 + i);
      apz_m_channel_clean(h, 2);
      if (i == 3) erase_beats(h, 0, marker - 1);
      f.push_back(add_frame(h, 4));
    end
    reset_dut(MODE_M16);
    gap_pct = 10;
    for (int i = 0; i < 8; i++) begin
      if (i == 3) begin
        append_frame(f[i], 0, 1999);
        if (variant == 1) append_beats(1, '0);
        append_frame(f[i], (variant == 1) ? 2000 : 2001, period - 1);
      end else begin
        append_frame(f[i], 0, period - 1);
      end
    end
    for (int i = 0; i < 3; i++) expect_frame(f[i]);
    expect_unchecked();
    for (int i = 4; i < 8; i++) expect_frame(f[i]);
    finish_stream("slip");
    want_lock = 5 * period + marker - 1 + ((variant == 1) ? 1 : -1);
    check(n_lock == 2 && lock_beat == want_lock, $sformatf(
          "slip by %0s beat: %0d locks, lock at beat %0d, expected %0d",
          (variant == 1) ? "an inserted" : "a lost",
          n_lock,
          lock_beat,
          want_lock
          ));
    check(n_loss == 1, $sformatf("slip: %0d losses of lock, expected the re-acquisition", n_loss));
  end

  // flywheel re-acquisition in the middle of a codeword: sync-lost record, next ones normal
  f.delete();
  for (int i = 0; i < 7; i++) begin
    h = new_handle(4, seed * 5000 + i);
    apz_m_channel_clean(h, 2);
    if (i == 3) erase_beats(h, 0, marker - 1);
    f.push_back(add_frame(h, 4));
  end
  reset_dut(MODE_M16);
  gap_pct = 10;
  for (int i = 0; i < 7; i++) begin
    if (i == 3) append_frame(f[i], 0, marker + 999);
    else append_frame(f[i], 0, period - 1);
  end
  for (int i = 0; i < 3; i++) expect_frame(f[i]);
  expect_lost();
  for (int i = 4; i < 7; i++) expect_frame(f[i]);
  finish_stream("flywheel re-acquisition");
  check(n_lock == 2 && n_loss == 1, $sformatf(
        "flywheel re-acquisition: %0d locks, %0d losses", n_lock, n_loss));
endtask

// no free buffer at the marker drops the whole codeword; loopback holds the encoder instead
task automatic test_drop(input int seed);
  int f[$];
  int period;
  int cycles;
  period = 3812;
  set_thresholds();

  f.delete();
  for (int i = 0; i < 8; i++) f.push_back(clean_frame(4, seed * 6000 + i, 2));
  reset_dut(MODE_M16);
  gap_pct   = 5;
  ctl_stall = 1'b1;
  foreach (f[i]) append_frame(f[i], 0, period - 1);
  foreach (f[i]) if (i <= 2 || i >= 5) expect_frame(f[i]);
  while (stream_pos < 4 * period + 100) @(posedge clk);
  ctl_stall = 1'b0;
  finish_stream("drop");
  check(n_drop_cw == 2, $sformatf("drop: %0d codewords counted, expected 2", n_drop_cw));
  check(n_drop_beat == 2 * 3780, $sformatf(
        "drop: %0d beats counted, expected %0d", n_drop_beat, 2 * 3780));

  // reset in mid-traffic, the first beat after the reset is taken
  f.delete();
  for (int i = 0; i < 3; i++) f.push_back(clean_frame(4, seed * 7000 + i, 2));
  reset_dut(MODE_M16);
  gap_pct = 0;
  foreach (f[i]) append_frame(f[i], 0, period - 1);
  expect_frame(f[0]);
  while (stream_pos < period + 600) @(posedge clk);
  check(ctl_state != CTL_IDLE, "reset in traffic: the first codeword is not being read");
  rst_n <= 1'b0;
  @(posedge clk);
  restart_stream();
  f.delete();
  for (int i = 0; i < 3; i++) f.push_back(clean_frame(4, seed * 7100 + i, 2));
  exp_q.delete();
  n_accepted <= 0;
  foreach (f[i]) begin
    append_frame(f[i], 0, period - 1);
    expect_frame(f[i]);
  end
  repeat (3) @(posedge clk);
  check(stream_pos == 0, "beat taken during reset");
  rst_n <= 1'b1;
  finish_stream("reset in traffic");

  // loopback: the encoder is held, nothing is dropped
  f.delete();
  for (int i = 0; i < 7; i++) f.push_back(clean_frame(4, seed * 8000 + i, 1));
  reset_dut(MODE_M16);
  cfg_loopback = 1'b1;
  src_lb = 1'b1;
  lb_held_seen <= 1'b0;
  gap_pct   = 5;
  ctl_stall = 1'b1;
  foreach (f[i]) begin
    append_frame(f[i], 0, period - 1);
    expect_frame(f[i]);
  end
  cycles = 0;
  while (cycles < 5 * period) begin
    @(posedge clk);
    cycles++;
  end
  check(lb_held_seen, "loopback: encoder never held");
  check(stream_pos < 4 * period, "loopback: stream ran on without a free buffer");
  ctl_stall = 1'b0;
  finish_stream("loopback");
  check(n_drop_cw == 0 && n_drop_beat == 0, $sformatf("loopback: %0d codewords dropped", n_drop_cw
        ));
  cfg_loopback = 1'b0;
  src_lb = 1'b0;
endtask

// one and two flipped bits on a row write
task automatic test_ecc(input int seed);
  int f[$];
  int period;
  period = 3812;
  set_thresholds();
  f.delete();
  for (int i = 0; i < 4; i++) f.push_back(clean_frame(4, seed * 9000 + i, 2));
  reset_dut(MODE_M16);
  gap_pct = 10;
  skip_ded_symbol = 1'b1;
  foreach (f[i]) begin
    append_frame(f[i], 0, period - 1);
    expect_frame(f[i]);
  end
  while (stream_pos < 32 + 500) @(posedge clk);
  inj_arm <= 1'b1;
  inj_double <= 1'b0;
  @(posedge clk);
  inj_arm <= 1'b0;
  while (stream_pos < period + 32 + 1700) @(posedge clk);
  inj_arm <= 1'b1;
  inj_double <= 1'b1;
  @(posedge clk);
  inj_arm <= 1'b0;
  inj_double <= 1'b0;
  finish_stream("ecc");
  check(n_sec == 1, $sformatf("ecc: %0d corrected reads, expected 1", n_sec));
  check(n_ded == 1, $sformatf("ecc: %0d detected reads, expected 1", n_ded));
  skip_ded_symbol = 1'b0;
endtask

// one slip of the input timing while locked on clean input; frames f[0..5] of one order, the slip
// lies in f[2] before beat `at`, negative slips drop beats and positive ones insert empty beats
task automatic run_slip(input int m_log2, input int f[6], input int slip, input int at,
                        inout real worst_periods, inout int worst_cw);
  int period;
  int marker;
  int clean_from;
  int want_lock;
  int first_new;
  int figure;
  int complete;
  string want_trace;
  string name;
  period = frame_period(f[0]);
  marker = marker_beats_of(m_log2);
  name   = $sformatf("slip %0d at M=%0d, beat %0d", slip, 1 << m_log2, at);
  reset_dut(mode_e'(m_log2 - 4));
  set_thresholds();
  cfg_loss_count = LOSS_W'(3);
  gap_pct = 10;

  append_frame(f[0], 0, period - 1);
  append_frame(f[1], 0, period - 1);
  append_frame(f[2], 0, at - 1);
  if (slip < 0) begin
    append_frame(f[2], at - slip, period - 1);
  end else begin
    append_beats(slip, '0);
    append_frame(f[2], at, period - 1);
  end
  for (int i = 3; i < 6; i++) append_frame(f[i], 0, period - 1);

  // f[2] was accepted before the slip and ends at its old position; an insertion of two beats or
  // more lets a codeword start at the old position after the missed marker, which ends sync-lost
  expect_frame(f[0]);
  expect_frame(f[1]);
  expect_unchecked();
  if (slip >= 2) expect_lost();
  for (int i = 3; i < 6; i++) expect_frame(f[i]);
  finish_stream(name);

  want_trace = (slip < 0) ? "SVLVL" : "SVLFVL";
  check(state_trace() == want_trace, $sformatf(
        "%s: sync states %s, expected %s", name, state_trace(), want_trace));
  check(n_lock == 2 && n_loss == 1, $sformatf(
        "%s: %0d locks and %0d losses, expected 2 and 1", name, n_lock, n_loss));
  check(verify_takes == 0, $sformatf("%s: %0d descriptor takes in VERIFY", name, verify_takes));

  // lock is declared at the end of the marker of f[4], wherever the slip put it
  want_lock = 4 * period + marker - 1 + slip;
  check(lock_beat == want_lock, $sformatf(
        "%s: lock regained at beat %0d, expected %0d", name, lock_beat, want_lock));

  // from the first beat of the new timing to the commit of f[3], the first codeword there
  clean_from = 2 * period + at + ((slip > 0) ? slip : 0);
  first_new  = 3 + ((slip >= 2) ? 1 : 0);
  if (commit_beat.size() > first_new) begin
    figure   = commit_beat[first_new] - clean_from;
    complete = 0;
    for (int k = 3; k < 6; k++) begin
      if ((k + 1) * period + slip - 1 <= commit_beat[first_new]) complete++;
    end
    $display(
        "%s: first codeword at the new position committed %0d beats (%.3f frame periods) after the slip, complete codewords of clean input before it: %0d",
        name, figure, real'(figure) / real'(period), complete);
    if (real'(figure) / real'(period) > worst_periods)
      worst_periods = real'(figure) / real'(period);
    if (complete > worst_cw) worst_cw = complete;
    check(figure <= 2 * period, $sformatf("%s: lock regained later than two frame periods", name));
  end else begin
    check(1'b0, $sformatf("%s: only %0d codewords committed", name, commit_beat.size()));
  end
endtask

// an acquisition-level marker planted `early` beats before the expected one while locked must
// not move sync, because the expected marker is still found
task automatic run_false_hit(input int seed, input int early);
  int h;
  int f[$];
  int period;
  int marker;
  int lane_of[32];
  period = 3812;
  marker = 32;
  f.delete();
  for (int i = 0; i < 5; i++) begin
    h = new_handle(4, seed * 4500 + i);
    apz_m_channel_clean(h, 2);

    // marker pulse lanes as the model transmits them (M = 16, one symbol a beat)
    for (int j = 0; j < marker; j++) begin
      lane_of[j] = -1;
      for (int lane = 0; lane < LANES; lane++) begin
        if (apz_m_rx_count(h, j, lane) != 0) lane_of[j] = lane;
      end
    end
    if (i == 1) begin
      for (int j = 0; j < early; j++) apz_m_set_rx(h, period - early + j, lane_of[j], 2, 0);
    end
    if (i == 2) begin
      for (int j = early; j < marker; j++) apz_m_set_rx(h, j - early, lane_of[j], 2, 0);
    end
    f.push_back(add_frame(h, 4));
  end
  reset_dut(MODE_M16);
  set_thresholds();
  gap_pct = 10;
  foreach (f[i]) begin
    append_frame(f[i], 0, period - 1);
    expect_frame(f[i]);
  end
  finish_stream("false hit");
  check(state_trace() == "SVLVL", $sformatf(
        "false hit %0d beats early: sync states %s, expected SVLVL", early, state_trace()));
  check(n_lock == 1 && n_loss == 0, $sformatf(
        "false hit %0d beats early: %0d locks, %0d losses, expected 1 and 0", early, n_lock, n_loss
        ));
  $display("false hit %0d beats before the expected marker: sync states %s, %0d locks, %0d losses",
           early, state_trace(), n_lock, n_loss);
endtask

task automatic test_slip(input int seed);
  int f[6];
  int slips[4] = '{-3, -1, 1, 3};
  int orders[2] = '{4, 7};
  int cw;
  int marker;
  real worst_periods;
  int worst_cw;
  worst_periods = 0.0;
  worst_cw = 0;
  foreach (orders[o]) begin
    for (int i = 0; i < 6; i++) f[i] = clean_frame(orders[o], seed * 4100 + orders[o] * 10 + i, 2);
    marker = marker_beats_of(orders[o]);
    cw = frame_period(f[0]) - marker;
    foreach (slips[s]) begin
      run_slip(orders[o], f, slips[s], marker + 1, worst_periods, worst_cw);
      run_slip(orders[o], f, slips[s], marker + cw / 2, worst_periods, worst_cw);
    end
  end
  $display(
      "slip while locked: first codeword at the new position committed at most %.3f frame periods after the slip (target 2), complete codewords of clean input before it: at most %0d (target 2)",
      worst_periods, worst_cw);
  check(worst_cw <= 2, "slip: more than two codewords of clean input before the commit");
  run_false_hit(seed, 5);
  run_false_hit(seed, 1);
  run_slip_lost_buffer(seed, 2, 0, 1'b0);
  run_slip_lost_buffer(seed, 17, 0, 1'b0);
  run_slip_lost_buffer(seed, 30, 0, 1'b0);
  run_slip_lost_buffer(seed, 9, 10, 1'b0);
  run_slip_lost_buffer(seed, 2, 0, 1'b1);
  run_slip_lost_buffer(seed, 30, 0, 1'b1);
endtask

// order change between jobs: frames a[] of the old job's order, then b[] of the new one; with
// retire_old the old order's thresholds go out of reach when the new job starts
task automatic run_order(input int seed, input int old_log2, input int new_log2,
                         input bit retire_old);
  int a[3];
  int b[3];
  int old_period;
  int new_period;
  int want_lock;
  string name;
  name = $sformatf("order change M=%0d to M=%0d", 1 << old_log2, 1 << new_log2);
  for (int i = 0; i < 3; i++) a[i] = clean_frame(old_log2, seed * 5500 + old_log2 * 10 + i, 2);
  for (int i = 0; i < 3; i++) b[i] = clean_frame(new_log2, seed * 5600 + new_log2 * 10 + i, 2);
  old_period = frame_period(a[0]);
  new_period = frame_period(b[0]);

  // back to back: the job ends with the commit of a[2], which then fills at the old order, and the
  // marker of b[0] right behind it is found at the new one
  reset_dut(mode_e'(old_log2 - 4));
  set_thresholds();
  gap_pct = 10;
  foreach (a[i]) append_frame(a[i], 0, old_period - 1);
  foreach (b[i]) append_frame(b[i], 0, new_period - 1);
  foreach (a[i]) expect_frame(a[i]);
  foreach (b[i]) expect_frame(b[i]);
  while (seq_r != seq_t'(3)) @(posedge clk);
  cur_mode <= mode_e'(new_log2 - 4);
  if (retire_old) begin
    check(n_lock == 1, $sformatf("%s: old order not locked when the job changes", name));
    retire_thresholds(mode_e'(old_log2 - 4));
  end
  finish_stream(name);
  want_lock = 3 * old_period + new_period + marker_beats_of(new_log2) - 1;
  check(n_lock == 2 && n_loss == 0, $sformatf(
        "%s: %0d locks, %0d losses, expected 2 and 0", name, n_lock, n_loss));
  check(lock_beat == want_lock, $sformatf(
        "%s: lock at beat %0d, expected %0d", name, lock_beat, want_lock));
  check(state_trace() == "SVLSVL", $sformatf(
        "%s: sync states %s, expected SVLSVL", name, state_trace()));
  $display("%s back to back: %0d records, lock at the new order at beat %0d", name, n_accepted,
           lock_beat);

  // the job changes while a provisional codeword of the old order fills: it leaves no record
  reset_dut(mode_e'(old_log2 - 4));
  set_thresholds();
  gap_pct = 10;
  append_frame(a[0], 0, old_period - 1);
  foreach (b[i]) append_frame(b[i], 0, new_period - 1);
  foreach (b[i]) expect_frame(b[i]);
  while (stream_pos < marker_beats_of(old_log2) + 500) @(posedge clk);
  check(sync_state == SYNC_VERIFY, $sformatf("%s: not verifying when the job changes", name));
  cur_mode <= mode_e'(new_log2 - 4);
  if (retire_old) retire_thresholds(mode_e'(old_log2 - 4));
  finish_stream({name, " while verifying"});
  want_lock = old_period + new_period + marker_beats_of(new_log2) - 1;
  check(n_lock == 1 && lock_beat == want_lock, $sformatf(
        "%s while verifying: %0d locks, lock at beat %0d, expected 1 at %0d",
        name,
        n_lock,
        lock_beat,
        want_lock
        ));
  check(state_trace() == "SVSVL", $sformatf(
        "%s while verifying: sync states %s, expected SVSVL", name, state_trace()));
  cur_mode <= MODE_M16;
endtask

task automatic test_order(input int seed);
  run_order(seed, 4, 7, 1'b0);
  run_order(seed, 6, 5, 1'b0);
endtask

// The old job's last codeword ends into an idle input while a job of another order is at the
// head, so that order's search starts in the gap. A job of a third order then reaches the head
// in the cycle after the first beat behind the gap was taken, which makes that beat one taken
// before the job, and its marker must not be found.
task automatic test_order_gap(input int seed);
  int a[3];
  int c[4];
  int old_period;
  int new_period;
  int want_lock;
  int head_beat;
  string name;
  name = "order change in an input gap";
  for (int i = 0; i < 3; i++) a[i] = clean_frame(4, seed * 5700 + i, 2);
  for (int i = 0; i < 4; i++) c[i] = clean_frame(5, seed * 5800 + i, 2);
  old_period = frame_period(a[0]);
  new_period = frame_period(c[0]);

  reset_dut(MODE_M16);
  set_thresholds();
  gap_pct = 10;
  foreach (a[i]) append_frame(a[i], 0, old_period - 1);
  foreach (a[i]) expect_frame(a[i]);
  for (int i = 1; i < 4; i++) expect_frame(c[i]);

  // the M = 128 job takes the head while a[2] fills, one cycle without a job before it
  while (seq_r != seq_t'(3)) @(posedge clk);
  desc_valid <= 1'b0;
  @(posedge clk);
  cur_mode   <= MODE_M128;
  desc_valid <= 1'b1;

  // input idle behind a[2]
  while (stream_pos < stream_q.size() || drv_valid) @(posedge clk);
  repeat (40) @(posedge clk);
  check(sync_state == SYNC_SEARCH, $sformatf("%s: not searching in the gap", name));
  desc_valid <= 1'b0;
  @(posedge clk);

  // the M = 32 job takes the head in the cycle after c[0]'s first beat is taken
  head_beat = stream_q.size();
  foreach (c[i]) append_frame(c[i], 0, new_period - 1);
  while (!(drv_valid && stream_pos == head_beat)) @(posedge clk);
  cur_mode   <= MODE_M32;
  desc_valid <= 1'b1;

  finish_stream(name);
  want_lock = 3 * old_period + 2 * new_period + marker_beats_of(5) - 1;
  check(n_lock == 2 && n_loss == 0, $sformatf(
        "%s: %0d locks, %0d losses, expected 2 and 0", name, n_lock, n_loss));
  check(lock_beat == want_lock, $sformatf(
        "%s: lock at beat %0d, expected %0d", name, lock_beat, want_lock));
  check(state_trace() == "SVLSVL", $sformatf(
        "%s: sync states %s, expected SVLSVL", name, state_trace()));
  $display("%s: %0d records, lock at M = 32 at beat %0d", name, n_accepted, lock_beat);
  cur_mode <= MODE_M16;
endtask

// thresholds above the marker length never hit
function automatic void retire_thresholds(input mode_e mode);
  cfg_acq_thr[mode]  = MARKER_SUM_W'(33);
  cfg_lock_thr[mode] = MARKER_SUM_W'(33);
endfunction

// one job of an order from a frame start, with the thresholds of some order out of reach: case 0
// leaves only this order's own, case 1 its acquisition threshold and case 2 its lock threshold
// out of reach
task automatic run_own_thresholds(input int seed, input int m_log2, input int which);
  int f[3];
  int period;
  int marker;
  mode_e mode;
  string name;
  mode = mode_e'(m_log2 - 4);
  name = $sformatf("thresholds M=%0d case %0d", 1 << m_log2, which);
  for (int i = 0; i < 3; i++) f[i] = clean_frame(m_log2, seed * 7300 + m_log2 * 10 + i, 2);
  period = frame_period(f[0]);
  marker = marker_beats_of(m_log2);

  reset_dut(mode);
  set_thresholds();
  case (which)
    0: begin
      for (int m = 0; m < 4; m++) if (mode_e'(m) != mode) retire_thresholds(mode_e'(m));
    end
    1: cfg_acq_thr[mode] = MARKER_SUM_W'(33);
    default: cfg_lock_thr[mode] = MARKER_SUM_W'(33);
  endcase
  gap_pct = 10;
  append_frame(f[0], 0, period - 1);
  append_frame(f[1], 0, period - 1);
  append_frame(f[2], 0, 15);
  if (which == 0) begin
    expect_frame(f[0]);
    expect_frame(f[1]);
  end
  finish_stream(name);

  case (which)
    0: begin
      check(n_lock == 1 && first_lock_beat == period + marker - 1, $sformatf(
            "%s: %0d locks, first at beat %0d, expected 1 at %0d",
            name,
            n_lock,
            first_lock_beat,
            period + marker - 1
            ));
      check(state_trace() == "SVL", $sformatf(
            "%s: sync states %s, expected SVL", name, state_trace()));
    end
    1: begin
      check(n_lock == 0 && n_accepted == 0, $sformatf(
            "%s: %0d locks and %0d codewords without acquisition", name, n_lock, n_accepted));
      check(state_trace() == "S", $sformatf("%s: sync states %s, expected S", name, state_trace()));
    end
    default: begin
      check(n_lock == 0 && n_accepted == 0, $sformatf(
            "%s: %0d locks and %0d codewords without lock", name, n_lock, n_accepted));
      check(state_trace() == "SV", $sformatf("%s: sync states %s, expected SV", name, state_trace()
            ));
    end
  endcase
endtask

// an acquisition threshold brought into reach as the first marker ends: the register takes the
// write at the clock edge that takes the marker's last beat (late = 0) or the beat after it
task automatic run_write_timing(input int seed, input int m_log2, input bit late);
  int f[3];
  int period;
  int marker;
  int want_lock;
  logic [MARKER_SUM_W-1:0] reset_value;
  mode_e mode;
  string name;
  mode = mode_e'(m_log2 - 4);
  name = $sformatf("threshold write M=%0d %s", 1 << m_log2, late ? "after the marker" : "on time");
  for (int i = 0; i < 3; i++) f[i] = clean_frame(m_log2, seed * 7700 + m_log2 * 10 + i, 2);
  period = frame_period(f[0]);
  marker = marker_beats_of(m_log2);

  reset_dut(mode);
  set_thresholds();
  reset_value = cfg_acq_thr[mode];
  cfg_acq_thr[mode] = MARKER_SUM_W'(33);
  gap_pct = 0;
  append_frame(f[0], 0, period - 1);
  append_frame(f[1], 0, period - 1);
  append_frame(f[2], 0, late ? marker + 15 : 15);
  if (!late) expect_frame(f[0]);
  expect_frame(f[1]);
  do @(posedge clk); while (!(drv_valid && stream_pos == marker - 1 + int'(late)));
  cfg_acq_thr[mode] <= reset_value;
  finish_stream(name);

  want_lock = (late ? 2 : 1) * period + marker - 1;
  check(n_lock == 1 && first_lock_beat == want_lock, $sformatf(
        "%s: %0d locks, first at beat %0d, expected 1 at %0d",
        name,
        n_lock,
        first_lock_beat,
        want_lock
        ));
  check(state_trace() == "SVL", $sformatf("%s: sync states %s, expected SVL", name, state_trace()));
endtask

// the ingest compares each marker with the thresholds of the order it searches or tracks
task automatic test_thresholds(input int seed);
  for (int m_log2 = 4; m_log2 <= 7; m_log2++) begin
    for (int which = 0; which < 3; which++) run_own_thresholds(seed, m_log2, which);
  end
  run_order(seed, 4, 7, 1'b1);
  for (int late = 0; late < 2; late++) begin
    run_write_timing(seed, 4, late[0]);
    run_write_timing(seed, 7, late[0]);
  end
  $display("thresholds: every order acquires and locks on its own thresholds only");
endtask

// switching the input restarts sync on the new one
task automatic test_input_switch(input int seed);
  int ext[$];
  int lb[$];
  int period;
  int marker;
  bit seen;
  period = 3812;
  marker = 32;
  set_thresholds();
  for (int i = 0; i < 3; i++) ext.push_back(clean_frame(4, seed * 8500 + i, 2));
  for (int i = 0; i < 4; i++) lb.push_back(clean_frame(4, seed * 8600 + i, 1));

  // locked on the external input, switch to loopback while ext[1] fills: it ends sync-lost
  reset_dut(MODE_M16);
  gap_pct = 10;
  foreach (ext[i]) append_frame(ext[i], 0, period - 1);
  expect_frame(ext[0]);
  expect_lost();
  foreach (lb[i]) expect_frame(lb[i]);
  while (stream_pos < period + marker + 1500) @(posedge clk);
  check(sync_state == SYNC_LOCK, "input switch: not locked before the switch");
  restart_stream();
  cfg_loopback = 1'b1;
  wait_state(SYNC_SEARCH, 8, seen);
  check(seen, "input switch to loopback: sync not back in SEARCH");
  src_lb = 1'b1;
  foreach (lb[i]) append_frame(lb[i], 0, period - 1);
  finish_stream("input switch to loopback");
  check(state_trace() == "SVLSVL", $sformatf(
        "input switch to loopback: sync states %s, expected SVLSVL", state_trace()));
  check(n_lock == 2, $sformatf("input switch to loopback: %0d locks", n_lock));

  // back to the external input while a provisional loopback codeword fills: no record for it
  reset_dut(MODE_M16);
  cfg_loopback = 1'b1;
  src_lb = 1'b1;
  gap_pct = 10;
  append_frame(lb[0], 0, period - 1);
  while (stream_pos < marker + 1500) @(posedge clk);
  check(sync_state == SYNC_VERIFY, "input switch to external: not verifying before the switch");
  restart_stream();
  cfg_loopback = 1'b0;
  wait_state(SYNC_SEARCH, 8, seen);
  check(seen, "input switch to external: sync not back in SEARCH");
  src_lb = 1'b0;
  foreach (ext[i]) append_frame(ext[i], 0, period - 1);
  foreach (ext[i]) expect_frame(ext[i]);
  finish_stream("input switch to external");
  check(state_trace() == "SVSVL", $sformatf(
        "input switch to external: sync states %s, expected SVSVL", state_trace()));
  check(n_lock == 1, $sformatf("input switch to external: %0d locks", n_lock));
  $display("input switch: sync restarted on the new input both ways, %0d locks", n_lock);
endtask
