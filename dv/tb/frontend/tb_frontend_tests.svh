// register values that software loads for each order, from the specification
function automatic void set_thresholds(input int m_log2);
  case (m_log2)
    4: begin
      cfg_acq_thr  = MARKER_SUM_W'(16);
      cfg_lock_thr = MARKER_SUM_W'(13);
    end
    5: begin
      cfg_acq_thr  = MARKER_SUM_W'(14);
      cfg_lock_thr = MARKER_SUM_W'(10);
    end
    6: begin
      cfg_acq_thr  = MARKER_SUM_W'(12);
      cfg_lock_thr = MARKER_SUM_W'(9);
    end
    default: begin
      cfg_acq_thr  = MARKER_SUM_W'(11);
      cfg_lock_thr = MARKER_SUM_W'(8);
    end
  endcase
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
  for (int m_log2 = 4; m_log2 <= 7; m_log2++) begin
    int nsyms;
    f.delete();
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
        if (frame_syms[f[i]][k].span.valid) span_syms++;
      end
    end
    many_syms = ovf_syms;

    reset_dut(mode_e'(m_log2 - 4));
    set_thresholds(m_log2);
    gap_pct = 20;
    foreach (f[i]) begin
      append_frame(f[i], 0, frame_period(f[i]) - 1);
      expect_frame(f[i]);
    end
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
  set_thresholds(m_log2);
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
  set_thresholds(4);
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

  // order change between jobs: sync restarts at the new order once the last codeword has ended
  f.delete();
  for (int i = 0; i < 3; i++) f.push_back(clean_frame(4, seed * 5500 + i, 2));
  for (int i = 0; i < 3; i++) f.push_back(clean_frame(6, seed * 5600 + i, 2));
  reset_dut(MODE_M16);
  gap_pct = 10;
  foreach (f[i]) append_frame(f[i], 0, frame_period(f[i]) - 1);
  for (int i = 0; i < 3; i++) expect_frame(f[i]);

  // the correlator refills over the first marker of the new order, so that codeword is missed
  expect_frame(f[4]);
  expect_frame(f[5]);
  while (seq_r != seq_t'(3)) @(posedge clk);
  cur_mode <= MODE_M64;
  set_thresholds(6);
  finish_stream("order change");
  check(n_lock == 2 && n_loss == 0, $sformatf("order change: %0d locks, %0d losses", n_lock, n_loss
        ));
endtask

// no free buffer at the marker drops the whole codeword; loopback holds the encoder instead
task automatic test_drop(input int seed);
  int f[$];
  int period;
  int cycles;
  period = 3812;
  set_thresholds(4);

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
  set_thresholds(4);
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
