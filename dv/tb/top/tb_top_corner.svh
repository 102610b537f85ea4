  // received slot of codeword symbol k
  function automatic void corner_set(input top_frame frame, input int k, input int slot,
                                     input int count, input int erased = 0);
    apz_m_set_rx(frame.h, frame.slot_beat(k, slot), slot % LANES, count, erased);
  endfunction

  function automatic int corner_count(input top_frame frame, input int k, input int slot);
    return apz_m_rx_count(frame.h, frame.slot_beat(k, slot), slot % LANES);
  endfunction

  function automatic int corner_erased(input top_frame frame, input int k, input int slot);
    return apz_m_rx_erased(frame.h, frame.slot_beat(k, slot), slot % LANES);
  endfunction

  function automatic void corner_clear_symbol(input top_frame frame, input int k);
    for (int slot = 0; slot < ppm_order(frame.mode); slot++) corner_set(frame, k, slot, 0);
  endfunction

  // symbol patterns over NZ_MAX, the pulse slot among the slots that compete for the pairs
  localparam int PATTERN_TIES_ABOVE = 0;
  localparam int PATTERN_TIES_BELOW = 1;
  localparam int PATTERN_LARGER = 2;
  localparam int PATTERN_ALL_SLOTS = 3;
  localparam int PATTERN_SATURATED = 4;
  localparam int PATTERN_TIES_AT_ONE = 5;
  localparam int PATTERNS = 6;

  function automatic void overflow_pattern(input top_frame frame, input int k, input int pattern);
    int order;
    int pulse;
    order = ppm_order(frame.mode);
    pulse = apz_m_sym_slot(frame.h, k);
    case (pattern)
      PATTERN_TIES_ABOVE: begin
        for (int j = 1; j <= NZ_MAX; j++) corner_set(frame, k, (pulse + j) % order, PULSE);
      end
      PATTERN_TIES_BELOW: begin
        for (int j = 1; j <= NZ_MAX; j++) corner_set(frame, k, (pulse + order - j) % order, PULSE);
      end
      PATTERN_LARGER: begin
        for (int j = 1; j <= NZ_MAX; j++) corner_set(frame, k, (pulse + j) % order, PULSE + 1);
        corner_set(frame, k, (pulse + NZ_MAX + 1) % order, 1);
      end
      PATTERN_ALL_SLOTS: begin
        for (int slot = 0; slot < order; slot++)
          if (slot != pulse) corner_set(frame, k, slot, 1 + (slot * 7 + k) % 15);
      end
      PATTERN_SATURATED: begin
        corner_set(frame, k, pulse, 15);
        for (int j = 1; j <= NZ_MAX; j++) corner_set(frame, k, (pulse + 2 * j - 1) % order, 15);
      end
      default: begin
        corner_set(frame, k, pulse, 1);
        for (int j = 1; j <= NZ_MAX + 1; j++) corner_set(frame, k, (pulse + order - j) % order, 1);
      end
    endcase
  endfunction

  // the stream as a compressor with ties going to the higher slot would leave it: the observed
  // nonzero slots it would drop are zeroed, so the model keeps the same pairs
  function automatic void ties_to_higher(input top_frame frame);
    for (int k = 0; k < apz_m_symbols(frame.h); k++) begin
      int slots[$];
      int counts[$];
      for (int slot = 0; slot < ppm_order(frame.mode); slot++) begin
        if (corner_erased(frame, k, slot) == 0 && corner_count(frame, k, slot) != 0) begin
          slots.push_back(slot);
          counts.push_back(corner_count(frame, k, slot));
        end
      end
      if (slots.size() <= NZ_MAX) continue;
      for (int keep = 0; keep < slots.size(); keep++) begin
        int above;
        above = 0;
        foreach (slots[i])
          if (counts[i] > counts[keep] || (counts[i] == counts[keep] && slots[i] > slots[keep]))
            above++;
        if (above >= NZ_MAX) corner_set(frame, k, slots[keep], 0);
      end
    end
  endfunction

  function automatic int decisions_differing(input top_frame a, input int pass_a, input top_frame b,
                                             input int pass_b);
    int wrong;
    wrong = 0;
    for (int t = 0; t < apz_m_info_bits(a.h); t++)
      if (apz_m_dec_bit(a.h, pass_a, t) != apz_m_dec_bit(b.h, pass_b, t)) wrong++;
    return wrong;
  endfunction

  // a decoded record against the model, with the failure flags stated
  function automatic void corner_check(input top_record rec, input top_frame frame, input job_t job,
                                       input int unsigned seq, input string what);
    check_decoded(rec, frame, job, seq, what);
    $display("%s: ITERS %0d, OVF_COUNT %0d, FLAGS 0x%03h (model %0d iterations, crc %0b, %0d overflowed)",
             what, rec.iters(), {rec.status[7], rec.status[6]}, rec.flags(), frame.iters, frame.crc,
             frame.ovf);
  endfunction

  // records and counters shown when a run comes up short
  task automatic corner_show_state(input string what);
    logic [31:0] data;
    foreach (records[i])
      $display("%s: record %0d entry %0d SEQ %0d ITERS %0d OVF_COUNT %0d FLAGS 0x%03h", what, i,
               records[i].entry, records[i].seq(), records[i].iters(),
               {records[i].status[7], records[i].status[6]}, records[i].flags());
    reg_read(REG_STATUS, data);
    $display("%s: STATUS 0x%08h", what, data);
    reg_read(REG_NEXT_SEQ, data);
    $display("%s: NEXT_SEQ %0d", what, data);
    reg_read(REG_JOB_STATUS, data);
    $display("%s: JOB_STATUS 0x%08h", what, data);
    reg_read(REG_CNT_DROP_CW, data);
    $display("%s: CNT_DROP_CW %0d", what, data);
    reg_read(REG_CNT_LOCK, data);
    $display("%s: CNT_LOCK %0d", what, data);
    reg_read(REG_CNT_LOCK_LOSS, data);
    $display("%s: CNT_LOCK_LOSS %0d, slot beats taken %0d", what, data, slot_beats);
  endtask

  // symbols over NZ_MAX: single symbols in a clean codeword, every second symbol in patterns
  // whose decode depends on the pairs kept, and a Poisson background above the NZ_MAX limit
  task automatic test_overflow();
    localparam int KB = 200;
    localparam int KS_BASE = 3000;
    localparam int LIMIT = 6;
    localparam int DIRECTED = 0;
    localparam int PATTERNED = 1;
    localparam int BACKGROUND = 2;
    localparam int CLEAN = 3;
    localparam int FRAMES = 4;
    int          between[$] = '{3, 4, 5, 6, 7, 8, 0, 11, 12, 13, 14, 15};
    int          bursts[$] = '{1, 2, 9, 10};
    int          failing[$] = '{DIRECTED, BACKGROUND};
    top_frame    frames[$];
    top_frame    alternative;
    top_record   list[$];
    job_t        job;
    int          ks;
    int          differing;
    int          mode;
    mode = MODE_M16;
    void'($value$plusargs("mode=%d", mode));
    u_watchdog.set_limit(64'(FRAMES) * 64'(frame_beats(mode)) * 3 + 300_000);
    repeat (FRAMES) frames.push_back(null);
    $display("overflow: M = %0d, NZ_MAX %0d, LLR_W %0d, N_OUTER %0d", ppm_order(mode), NZ_MAX,
             LLR_W, N_OUTER);

    // a background that overflows symbols at every NZ_MAX, with a signal strong enough to pass
    for (int t = 0; t < 6; t++) begin
      ks = KS_BASE * (4 + t) / 4;
      frames[BACKGROUND] = new_frame(seed * 100 + 2 + 17 * t, ks, KB, mode);
      clean_marker(frames[BACKGROUND].h);
      job = make_job(8'hE1, LIMIT, 1, apz_m_nominal_scale(ks, KB), apz_m_nominal_erase(ks), FRAMES,
                     mode);
      frames[BACKGROUND].decode(job);
      if (frames[BACKGROUND].crc && frames[BACKGROUND].ovf != 0) break;
      if (t < 5) apz_m_free(frames[BACKGROUND].h);
    end
    check(frames[BACKGROUND].crc && frames[BACKGROUND].ovf != 0, $sformatf(
          "input: no background frame with a passing CRC and an overflow up to Ks %0d milli", ks));
    $display("background %0d milli photons a slot, signal %0d milli, SCALE %0d", KB, ks, job.scale);

    // single symbols: ties, larger counts, every slot, two bursts around observed slots, and
    // two symbols at exactly NZ_MAX observed slots that must not count
    frames[DIRECTED] = new_frame(seed * 100, 0, 0, mode);
    overflow_pattern(frames[DIRECTED], 100, PATTERN_TIES_ABOVE);
    overflow_pattern(frames[DIRECTED], 200, PATTERN_LARGER);
    overflow_pattern(frames[DIRECTED], 300, PATTERN_ALL_SLOTS);
    corner_clear_symbol(frames[DIRECTED], 400);
    foreach (between[i]) if (i <= NZ_MAX) corner_set(frames[DIRECTED], 400, between[i], 1);
    foreach (bursts[i]) corner_set(frames[DIRECTED], 400, bursts[i], 5, 1);
    corner_clear_symbol(frames[DIRECTED], 500);
    for (int slot = 0; slot < NZ_MAX; slot++) corner_set(frames[DIRECTED], 500, 2 * slot, 1 + slot);
    for (int slot = 0; slot < 3; slot++) corner_set(frames[DIRECTED], 500, 2 * slot + 1, 9, 1);
    corner_clear_symbol(frames[DIRECTED], 600);
    for (int slot = 0; slot < NZ_MAX; slot++) corner_set(frames[DIRECTED], 600, 15 - slot, 3);
    frames[DIRECTED].decode(job);
    check(frames[DIRECTED].crc && frames[DIRECTED].ovf == 4, $sformatf(
          "input: directed frame crc %0b with %0d overflowed symbols, expected a pass and 4",
          frames[DIRECTED].crc, frames[DIRECTED].ovf));

    // every second symbol over NZ_MAX, decoded differently when ties go to the higher slot
    frames[PATTERNED] = new_frame(seed * 100 + 1, 0, 0, mode);
    alternative = new_frame(seed * 100 + 1, 0, 0, mode);
    for (int k = 0; k < apz_m_symbols(frames[PATTERNED].h); k += 2) begin
      overflow_pattern(frames[PATTERNED], k, (k / 2) % PATTERNS);
      overflow_pattern(alternative, k, (k / 2) % PATTERNS);
    end
    ties_to_higher(alternative);
    frames[PATTERNED].decode(job);
    alternative.decode(job);
    differing = decisions_differing(frames[PATTERNED], 2 * frames[PATTERNED].iters, alternative,
                                    2 * alternative.iters);
    $display("patterned frame: %0d decisions differ when ties go to the higher slot", differing);
    check(differing != 0 || frames[PATTERNED].iters != alternative.iters,
          "input: the patterned frame decodes alike whichever tied slot is kept");
    check_eq(frames[PATTERNED].ovf, (apz_m_symbols(frames[PATTERNED].h) + 1) / 2,
             "input: overflowed symbols of the patterned frame");
    apz_m_free(alternative.h);

    frames[CLEAN] = new_frame(seed * 100 + 3, 0, 0, mode);
    frames[CLEAN].decode(job);
    check(frames[CLEAN].crc && frames[CLEAN].ovf == 0, "input: clean frame not passing");
    foreach (frames[i])
      $display("frame %0d: model iterations %0d, crc %0b, overflowed symbols %0d", i,
               frames[i].iters, frames[i].crc, frames[i].ovf);

    axi_random(80, 5, 20);
    u_slot_source.gap_percent = 10;
    setup_ring(16);
    set_sync(mode);
    reg_write(REG_IRQ_STATUS, 32'h1FFF);
    push_job(job);
    reg_write(REG_CTRL, CTRL_ENABLE);
    foreach (frames[i]) feed_frame(frames[i].h);
    feed_on = 1'b1;
    wait_records(FRAMES, 300_000, "overflow");
    wait_cycles(50);
    check_sequence(0, 0, FRAMES, list);
    if (list.size() != FRAMES) begin
      corner_show_state("overflow");
      free_frames(frames);
      return;
    end

    corner_check(list[DIRECTED], frames[DIRECTED], job, DIRECTED, "single symbols");
    corner_check(list[PATTERNED], frames[PATTERNED], job, PATTERNED, "patterned symbols");
    corner_check(list[BACKGROUND], frames[BACKGROUND], job, BACKGROUND, "background");
    corner_check(list[CLEAN], frames[CLEAN], job, CLEAN, "clean codeword after them");
    foreach (failing[i]) begin
      int f;
      f = failing[i];
      check(list[f].flag(F_CRC_OK) && list[f].flag(F_OVERFLOW) && !list[f].flag(F_GOOD) &&
            list[f].flag(F_HAS_DATA), $sformatf(
            "frame %0d: FLAGS 0x%03h, expected CRC_OK and OVERFLOW without GOOD", f, list[f].flags()));
    end
    check(list[CLEAN].flag(F_GOOD) && !list[CLEAN].flag(F_OVERFLOW),
          "clean codeword after the overflows not good");
    reg_check(REG_CNT_OVF_CW, 32'hFFFF_FFFF, 3, "CNT_OVF_CW");
    reg_check(REG_CNT_GOOD, 32'hFFFF_FFFF, 1, "CNT_GOOD");
    reg_check(REG_CNT_FAILED, 32'hFFFF_FFFF, 3, "CNT_FAILED");
    reg_check(REG_CNT_RECORDS, 32'hFFFF_FFFF, FRAMES, "CNT_RECORDS");
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, "CNT_DROP_CW");
    free_frames(frames);
  endtask

  // erased slots of codeword symbol k, from one slot to another, across symbols
  function automatic void corner_erase(input top_frame frame, input int first_k, input int first_slot,
                                       input int last_k, input int last_slot);
    int order;
    order = ppm_order(frame.mode);
    for (int k = first_k; k <= last_k; k++) begin
      for (int slot = (k == first_k) ? first_slot : 0;
           slot <= ((k == last_k) ? last_slot : order - 1); slot++)
        corner_set(frame, k, slot, corner_count(frame, k, slot), 1);
    end
  endfunction

  // directed bursts over a noisy codeword: a run of whole symbols, a burst across a symbol
  // boundary, two bursts in one symbol, and the first and last symbols
  function automatic top_frame erasure_frame(input int frame_seed, input int ks, input int kb);
    top_frame frame;
    int       last;
    frame = new_frame(frame_seed, ks, kb);
    clean_marker(frame.h);
    last = apz_m_symbols(frame.h) - 1;
    corner_erase(frame, 100, 0, 139, 15);
    corner_erase(frame, 500, 9, 501, 6);
    corner_erase(frame, 700, 2, 700, 4);
    corner_erase(frame, 700, 11, 700, 13);
    corner_erase(frame, 0, 0, 0, 5);
    corner_erase(frame, last, 10, last, 15);
    return frame;
  endfunction

  // erasure bursts decoded with the job's erasure metric, a second job with another metric on
  // the same stream, and an all-erased codeword
  task automatic test_erasure();
    localparam int KS = 1200;
    localparam int KB = 10;
    localparam int LIMIT = 8;
    localparam int SHORT_LIMIT = 2;
    localparam int OTHER_ERASE = 30;
    localparam int RANDOM_BURSTS = 0;
    localparam int DIRECTED = 1;
    localparam int ALL_ERASED = 2;
    localparam int CLEAN = 3;
    localparam int OTHER_JOB = 4;
    localparam int FRAMES = 5;
    top_frame  frames[$];
    top_frame  probe;
    top_record list[$];
    job_t      job;
    job_t      other;
    job_t      jobs[$];
    int        erased;
    int        seed_used;
    u_watchdog.set_limit(500_000);

    job = make_job(8'hE2, LIMIT, 1, apz_m_nominal_scale(KS, KB), apz_m_nominal_erase(KS), 4);
    other = make_job(8'hE3, SHORT_LIMIT, 1, job.scale, OTHER_ERASE, 1);
    $display("erasure: SCALE %0d, ERASE %0d and %0d", job.scale, job.erase, other.erase);

    // random bursts of 24 slots in 2% of the beats, from the model's channel
    for (int t = 0; t < 6; t++) begin
      seed_used = seed * 100 + 17 * t;
      frames.push_back(new_frame(seed_used, KS, KB));
      apz_m_channel(frames[0].h, seed_used * 7 + 3, KS, KB, 20_000, 24);
      clean_marker(frames[0].h);
      frames[0].decode(job);
      if (frames[0].crc && frames[0].iters > 1) break;
      if (t < 5) free_frames(frames);
    end
    erased = 0;
    for (int beat = frames[0].shape.marker_beats; beat < frames[0].shape.frame_beats; beat++)
      for (int lane = 0; lane < LANES; lane++) erased += apz_m_rx_erased(frames[0].h, beat, lane);
    $display("random bursts: %0d slots erased", erased);
    check(frames[RANDOM_BURSTS].crc && frames[RANDOM_BURSTS].iters > 1 && erased > 0,
          "input: no frame with random bursts that needs iterations and passes");

    frames.push_back(erasure_frame(seed * 100 + 1, KS, KB));
    frames[DIRECTED].decode(job);
    check(frames[DIRECTED].crc && frames[DIRECTED].iters > 1,
          "input: the directed bursts frame does not need iterations and pass");

    frames.push_back(new_frame(seed * 100 + 2, KS, KB));
    erase_beats(frames[ALL_ERASED].h, frames[ALL_ERASED].shape.marker_beats,
                frames[ALL_ERASED].shape.frame_beats - 1);
    frames[ALL_ERASED].decode(job);
    check(frames[ALL_ERASED].iters == LIMIT && !frames[ALL_ERASED].crc,
          "input: all-erased codeword does not run to the limit and fail");

    frames.push_back(new_frame(seed * 100 + 3, 0, 0));
    frames[CLEAN].decode(job);

    // the same directed stream under the other job, whose decisions depend on its metric
    frames.push_back(erasure_frame(seed * 100 + 1, KS, KB));
    frames[OTHER_JOB].decode(other);
    probe = erasure_frame(seed * 100 + 1, KS, KB);
    begin
      int alternatives[$];
      alternatives = '{job.erase, 40};
      foreach (alternatives[i]) begin
        job_t changed;
        int   wrong;
        changed = other;
        changed.erase = alternatives[i];
        probe.decode(changed);
        wrong = decisions_differing(frames[OTHER_JOB], 2 * frames[OTHER_JOB].iters, probe,
                                    2 * probe.iters);
        $display("other job: %0d decisions differ at ERASE %0d", wrong, alternatives[i]);
        check(wrong != 0, $sformatf("input: the other job decodes alike at ERASE %0d",
                                    alternatives[i]));
      end
    end
    apz_m_free(probe.h);
    foreach (frames[i])
      $display("frame %0d: model iterations %0d, crc %0b, overflowed symbols %0d", i,
               frames[i].iters, frames[i].crc, frames[i].ovf);
    repeat (4) jobs.push_back(job);
    jobs.push_back(other);

    axi_random(80, 5, 20);
    u_slot_source.gap_percent = 10;
    setup_ring(16);
    push_job(job);
    push_job(other);
    reg_write(REG_CTRL, CTRL_ENABLE);

    // the all-erased codeword decodes for the whole limit beside the codeword before it, so the
    // input holds tvalid low until two records are out, to keep a channel buffer free for the
    // next marker; beats of silence would be taken as codewords in FLYWHEEL
    for (int i = 0; i <= ALL_ERASED; i++) feed_frame(frames[i].h);
    feed_on = 1'b1;
    wait_records(2, 200_000, "erasure, first two codewords");
    for (int i = ALL_ERASED + 1; i < FRAMES; i++) feed_frame(frames[i].h);
    wait_records(FRAMES, 400_000, "erasure");
    wait_cycles(50);
    check_sequence(0, 0, FRAMES, list);
    if (list.size() != FRAMES) corner_show_state("erasure");
    foreach (list[i]) begin
      if (i < FRAMES)
        corner_check(list[i], frames[i], jobs[i], i, $sformatf("seq %0d", i));
    end
    if (list.size() == FRAMES) begin
      check(list[RANDOM_BURSTS].flag(F_GOOD) && list[DIRECTED].flag(F_GOOD),
            "codewords with erasure bursts not good");
      check(list[ALL_ERASED].iters() == LIMIT && !list[ALL_ERASED].flag(F_GOOD) &&
            !list[ALL_ERASED].flag(F_CRC_OK), $sformatf(
            "all-erased codeword: ITERS %0d, FLAGS 0x%03h, expected the limit and a failure",
            list[ALL_ERASED].iters(), list[ALL_ERASED].flags()));
      check(list[CLEAN].flag(F_GOOD), "clean codeword after the all-erased one not good");
    end
    begin
      int failed;
      int overflowed;
      failed = 0;
      overflowed = 0;
      foreach (frames[i]) begin
        if (!frames[i].crc || frames[i].ovf != 0) failed++;
        if (frames[i].ovf != 0) overflowed++;
      end
      reg_check(REG_CNT_FAILED, 32'hFFFF_FFFF, failed, "CNT_FAILED");
      reg_check(REG_CNT_OVF_CW, 32'hFFFF_FFFF, overflowed, "CNT_OVF_CW");
      reg_check(REG_CNT_GOOD, 32'hFFFF_FFFF, FRAMES - failed, "CNT_GOOD");
    end
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, "CNT_DROP_CW");
    free_frames(frames);
  endtask

  // erasure bursts over markers in LOCK at M = 16: two misses held by FLYWHEEL, the third
  // dropping lock, clean input regaining it, then a burst followed at once by a slip of one
  // beat late and one beat early
  task automatic test_sync_burst();
    localparam int MODE = MODE_M16;
    localparam int FRAMES = 13;
    localparam int BURST_FIRST = 4;
    localparam int BURST_AFTER_MARKER = 12;
    localparam int LOST_FRAME = 4;
    int              burst    [FRAMES] = '{0, 0, 1, 1, 1, 0, 0, 1, 0, 0, 1, 0, 0};
    int              slip     [FRAMES] = '{0, 0, 0, 0, 0, 0, 0, 1, 0, 0, -1, 0, 0};
    int              state    [FRAMES] = '{1, 2, 3, 3, 0, 1, 2, 3, 1, 2, 3, 1, 2};
    int              losses   [FRAMES] = '{0, 0, 0, 0, 1, 1, 1, 1, 2, 2, 2, 3, 3};
    int              locks    [FRAMES] = '{0, 1, 1, 1, 1, 1, 2, 2, 2, 3, 3, 3, 4};
    int              first_item[FRAMES];
    int              slip_item[FRAMES];
    top_frame        frames   [$];
    top_frame        expected [$];
    int              kinds    [$];
    top_record       list     [$];
    job_t            job;
    int              period;
    int              marker;
    int              cut;
    int              item;
    int unsigned     count;
    longint unsigned regain_from;
    longint unsigned worst_clean;
    longint unsigned worst_marker;
    int              regain_frame;
    string           regain_what;
    period = frame_beats(MODE);
    marker = marker_beats(MODE);
    cut = marker + BURST_AFTER_MARKER + 1;
    u_watchdog.set_limit(64'(FRAMES + 4) * 64'(period) * 2 + 200_000);
    job = make_job(8'hE4, 3, 1, sync_scale(MODE), 40, 0, MODE);

    for (int f = 0; f < FRAMES; f++) begin
      frames.push_back(new_frame(seed * 100 + f, 0, 0, MODE));
      if (burst[f] != 0) begin
        erase_beats(frames[f].h, BURST_FIRST, marker + BURST_AFTER_MARKER);
        check(marker_hits(frames[f]) < lock_threshold(MODE), $sformatf(
              "input: frame %0d marker still hit under the burst", f));
      end
    end

    // the slot stream: a slip inserts a silent beat or drops one right after the burst
    item = 0;
    for (int f = 0; f < FRAMES; f++) begin
      first_item[f] = item;
      slip_item[f] = -1;
      if (slip[f] == 0) begin
        feed_frame(frames[f].h);
        item++;
      end else begin
        sync_beat_t stream[$];
        sync_beat_t beat;
        sync_feed_part(frames[f].h, 0, cut - 1);
        item++;
        slip_item[f] = item;
        if (slip[f] > 0) begin
          feed_silence(slip[f]);
          sync_feed_part(frames[f].h, cut, period - 1);
          item += 2;
        end else begin
          sync_feed_part(frames[f].h, cut - slip[f], period - 1);
          item++;
        end
        for (int b = 0; b < cut; b++) begin
          beat.h = frames[f].h;
          beat.beat = b;
          stream.push_back(beat);
        end
        for (int b = 0; b < slip[f]; b++) begin
          beat.h = -1;
          beat.beat = 0;
          stream.push_back(beat);
        end
        for (int b = (slip[f] < 0) ? cut - slip[f] : cut; b < period; b++) begin
          beat.h = frames[f].h;
          beat.beat = b;
          stream.push_back(beat);
        end
        for (int b = 0; b < period; b++) begin
          beat.h = frames[f+1].h;
          beat.beat = b;
          stream.push_back(beat);
        end
        check(sync_hits(stream, period, MODE) < lock_threshold(MODE), $sformatf(
              "input, frame %0d: the expected position still hits after the slip", f));
        check(sync_hits(stream, period + slip[f], MODE) >= acq_threshold(MODE), $sformatf(
              "input, frame %0d: the next marker below the acquisition threshold", f));
        for (int s = period - marker; s <= period + marker / 2; s++)
          if (s != period + slip[f] && sync_hits(stream, s, MODE) >= acq_threshold(MODE))
            fail($sformatf("input, frame %0d: a second acquisition hit at beat %0d", f, s));
        expected.push_back(sync_seen_frame(seed * 100 + f, MODE, stream));
        kinds.push_back(SYNC_RECORD_SEEN);
        continue;
      end
      if (f == LOST_FRAME) continue;
      expected.push_back(frames[f]);
      kinds.push_back(SYNC_RECORD_SENT);
    end
    foreach (expected[i]) begin
      expected[i].decode(job);
      if (kinds[i] == SYNC_RECORD_SENT)
        check(expected[i].crc, $sformatf("input: record %0d not passing in the model", i));
    end

    axi_random(100, 0, 0);
    u_slot_source.gap_percent = 0;
    setup_ring(16);
    set_sync(MODE);
    push_job(job);
    reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_LOCK));
    reg_write(REG_CTRL, CTRL_ENABLE);
    fork
      ring_consumer();
    join_none
    start_consumer();
    sync_poll_start();
    feed_on = 1'b1;

    // state, counters and interrupts after every marker
    worst_clean = 0;
    worst_marker = 0;
    regain_from = 0;
    regain_frame = 0;
    for (int f = 0; f < FRAMES; f++) begin
      string       what;
      logic [31:0] irq_status;
      what = $sformatf("frame %0d", f);
      sync_wait_item_beat(first_item[f], marker + LOCK_LATENCY + 64, 3 * period, what);
      reg_check(REG_STATUS, 32'h3, state[f], $sformatf("%s: STATUS.SYNC %s expected", what,
                                                       sync_state_name(state[f])));
      reg_check(REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, losses[f], $sformatf("%s: CNT_LOCK_LOSS", what));
      reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, locks[f], $sformatf("%s: CNT_LOCK", what));
      reg_read(REG_IRQ_STATUS, irq_status);
      check_eq(irq_status[IRQ_LOSS], (f > 0 && losses[f] != losses[f-1]) ? 1 : 0, $sformatf(
               "%s: IRQ_STATUS.LOSS", what));
      check_eq(irq_status[IRQ_LOCK], (f > 0 && locks[f] != locks[f-1]) ? 1 : 0,
               $sformatf("%s: IRQ_STATUS.LOCK", what));
      reg_write(REG_IRQ_STATUS, 32'h1FFF);

      // lock regained from the end of the last burst, or from the slip, with the next frame's
      // marker the first whole one
      if (f == LOST_FRAME) begin
        regain_from = feed_item_start[first_item[f]] + marker + BURST_AFTER_MARKER + 1;
        regain_frame = f + 1;
        regain_what = "last burst";
      end
      if (slip[f] != 0) begin
        regain_from = feed_item_start[slip_item[f]];
        regain_frame = f + 1;
        regain_what = $sformatf("slip of %0d beat", slip[f]);
      end
      if (f > 0 && locks[f] != locks[f-1] && regain_from != 0) begin
        sync_lock_bound($sformatf("%s after the %s", what, regain_what), period, regain_from,
                        feed_item_start[first_item[regain_frame]], worst_clean, worst_marker);
        regain_from = 0;
      end
    end
    sync_poll_stop();
    check(sync_state_trace() ==
          "SEARCH VERIFY LOCK FLYWHEEL SEARCH VERIFY LOCK FLYWHEEL VERIFY LOCK FLYWHEEL VERIFY LOCK",
          $sformatf("STATUS.SYNC went %s", sync_state_trace()));
    sync_lock_summary("at M = 16 after erasure bursts and slips", period, worst_clean,
                      worst_marker);

    feed_wait_empty(2 * period);
    drain_records(300_000, count);
    consumer_stop();
    check_sequence(0, 0, count, list);
    sync_check_records(list, kinds, expected, frames, job, "bursts and slips");
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, "CNT_DROP_CW");
    reg_check(REG_STATUS, 32'h3, SYNC_STATE_LOCK, "STATUS.SYNC at the end");
    foreach (expected[i]) if (kinds[i] == SYNC_RECORD_SEEN) apz_m_free(expected[i].h);
    free_frames(frames);
  endtask
