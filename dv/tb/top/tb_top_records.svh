  // job settings as pushed, and as the status record carries them
  typedef struct {
    logic [7:0] id;
    int         mode;
    int         rate;
    int         early;
    int         limit;
    int         scale;
    int         erase;
    int         count;
  } job_t;

  // frame layout of one PPM order and rate, as the model builds it
  typedef struct {
    int m_log2;
    int frame_beats;
    int marker_beats;
    int codeword_beats;
    int symbol_beats;
    int data_bytes;
  } layout_t;

  layout_t layouts[int];

  function automatic layout_t layout(input int mode, input int rate);
    int h;
    layout_t shape;
    if (layouts.exists(mode * 2 + rate)) return layouts[mode*2+rate];
    h = apz_m_new(mode + 4, rate, NZ_MAX, LLR_W, SM_W, N_OUTER, WIN_LEN);
    shape.m_log2 = mode + 4;
    shape.frame_beats = apz_m_frame_beats(h);
    shape.marker_beats = apz_m_marker_beats(h);
    shape.codeword_beats = shape.frame_beats - shape.marker_beats;
    shape.symbol_beats = shape.marker_beats / MARKER_SYMS;
    shape.data_bytes = apz_m_data_bytes(h);
    apz_m_free(h);
    layouts[mode*2+rate] = shape;
    return shape;
  endfunction

  function automatic int frame_beats(input int mode);
    return layout(mode, RATE_12).frame_beats;
  endfunction

  function automatic int marker_beats(input int mode);
    return layout(mode, RATE_12).marker_beats;
  endfunction

  function automatic int codeword_beats(input int mode);
    return layout(mode, RATE_12).codeword_beats;
  endfunction

  function automatic int frame_bytes(input int rate);
    return layout(MODE_M16, rate).data_bytes;
  endfunction

  function automatic int ppm_order(input int mode);
    return 16 << mode;
  endfunction

  // sync thresholds of each PPM order, from the specification
  function automatic int acq_threshold(input int mode);
    case (mode)
      MODE_M16: return 16;
      MODE_M32: return 14;
      MODE_M64: return 12;
      default: return 11;
    endcase
  endfunction

  function automatic int lock_threshold(input int mode);
    case (mode)
      MODE_M16: return 13;
      MODE_M32: return 10;
      MODE_M64: return 9;
      default: return 8;
    endcase
  endfunction

  function automatic string mode_name(input int mode, input int rate);
    return $sformatf("M = %0d rate %s", ppm_order(mode), (rate == RATE_23) ? "2/3" : "1/2");
  endfunction

  // one codeword sent on the slot input, with the model's results under one job
  class top_frame;
    int         h;
    int         mode;
    int         rate;
    layout_t    shape;
    logic [7:0] user[];
    bit         decoded;
    int         iters;
    bit         crc;
    int         ovf;
    logic [7:0] decided[];

    function new(input int handle, input int frame_mode, input int frame_rate,
                 input layout_t frame_shape);
      h = handle;
      mode = frame_mode;
      rate = frame_rate;
      shape = frame_shape;
      user = new[shape.data_bytes];
      foreach (user[i]) user[i] = 8'(apz_m_data_byte(h, i));
    endfunction

    // slot input position of a slot of codeword symbol k
    function automatic int slot_beat(input int k, input int slot);
      return shape.marker_beats + k * shape.symbol_beats + slot / LANES;
    endfunction

    // decisions of one outer pass, first info bit in bit 7
    function automatic void decisions(input int pass, ref logic [7:0] bytes[]);
      bytes = new[shape.data_bytes];
      foreach (bytes[i]) begin
        for (int b = 0; b < 8; b++) bytes[i][7-b] = 1'(apz_m_dec_bit(h, pass, 8 * i + b));
      end
    endfunction

    function automatic void decode(input job_t job);
      if (job.mode != mode || job.rate != rate)
        fail($sformatf("testbench: a frame at mode %0d rate %0d decoded under mode %0d rate %0d",
                       mode, rate, job.mode, job.rate));
      apz_m_dec_init(h, job.scale, job.erase);
      iters = apz_m_decode(h, job.limit, job.early);
      crc = apz_m_crc_ok(h, 2 * iters) != 0;
      ovf = apz_m_cs_ovf_count(h);
      decisions(2 * iters, decided);
      decoded = 1'b1;
    endfunction
  endclass

  // a status record seen on the AXI port, with the frame bytes of its entry
  class top_record;
    int unsigned     epoch;
    int unsigned     entry;
    longint unsigned cycle;
    logic [7:0]      status[STATUS_BYTES];
    logic [7:0]      data[];
    bit              superseded;

    function automatic int unsigned seq();
      return {status[1], status[0]};
    endfunction
    function automatic logic [31:0] flags();
      return {status[11], status[10], status[9], status[8]};
    endfunction
    function automatic int unsigned iters();
      return status[4];
    endfunction
    function automatic int unsigned length();
      return {status[13], status[12]};
    endfunction
    function automatic int rate();
      return int'(status[3][4]);
    endfunction
    function automatic bit flag(input int unsigned bit_no);
      return flags()[bit_no];
    endfunction
  endclass

  typedef struct packed {
    logic [39:0] addr;
    logic [7:0]  len;
  } aw_t;

  // APB access phases, logged while a test asks for them
  typedef struct {
    longint unsigned cycle;
    logic [11:0]     addr;
    bit              write;
    logic [31:0]     data;
  } apb_access_t;

  bit          apb_log_on = 1'b0;
  apb_access_t apb_log[$];

  int unsigned     reset_cycles = 0;
  int unsigned     hard_epoch = 0;
  int unsigned     first_burst = 0;
  aw_t             aw_q[$];
  top_record       records[$];
  int unsigned     last_status_burst[longint unsigned];
  // aperture 0 beats, counted in the cycle in which they reach the ingest
  longint unsigned slot_beats = 0;
  longint unsigned irq_rise_cycle = 0;
  longint unsigned irq_fall_cycle = 0;
  longint unsigned status_response_cycle = 0;
  longint unsigned irq_rise_beats = 0;
  int unsigned     irq_rises = 0;
  logic            irq_prev = 1'b0;
  int unsigned     ring_entries = 16;
  longint unsigned ring_base = RING_BASE;
  int unsigned     ring_rd = 0;
  bit              consumer_on = 1'b0;
  bit              consumer_busy = 1'b0;

  // AWLEN of the frame burst at an entry offset: 16 beats, the last burst the rest
  function automatic int unsigned burst_len(input int unsigned write_beats,
                                            input longint unsigned offset);
    int unsigned first;
    first = int'(offset / WRITE_BEAT_BYTES);
    return ((write_beats - first < BURST_BEATS) ? write_beats - first : BURST_BEATS) - 1;
  endfunction

  // captures every status write when its response returns, then forgets the entry, so that a
  // later record in the same entry shows only its own bytes
  function automatic void capture(input logic [39:0] addr);
    top_record       rec;
    longint unsigned base;
    int              unwritten;
    int              stray;
    int              status_burst;
    base = longint'(addr) & ~64'h7FF;
    rec = new;
    rec.epoch = hard_epoch;
    rec.entry = int'((base - ring_base) / ENTRY_BYTES);
    rec.cycle = cycle;
    unwritten = 0;
    for (int b = 0; b < STATUS_BYTES; b++) begin
      rec.status[b] = u_memory.read_byte(base + STATUS_OFFSET + b);
      if (!u_memory.written(base + STATUS_OFFSET + b)) unwritten++;
    end
    // a status burst drained by a soft reset carries no strobes, and its response is discarded
    if (unwritten == STATUS_BYTES) begin
      $display("entry %0d: status burst without strobes answered, not a record", rec.entry);
      return;
    end
    check_eq(unwritten, 0, $sformatf("entry %0d: status bytes not written", rec.entry));
    check(base >= ring_base && rec.entry < ring_entries, $sformatf(
          "status record at 0x%0h outside the ring", base));

    if (rec.flag(F_HAS_DATA)) begin
      rec.data = new[rec.length()];
      unwritten = 0;
      foreach (rec.data[i]) begin
        rec.data[i] = u_memory.read_byte(base + i);
        if (!u_memory.written(base + i)) unwritten++;
      end
      check_eq(unwritten, 0, $sformatf("entry %0d seq %0d: frame bytes not written", rec.entry,
                                       rec.seq()));
      stray = 0;
      for (int b = rec.length(); b < STATUS_OFFSET; b++) if (u_memory.written(base + b)) stray++;
      check_eq(stray, 0, $sformatf("entry %0d seq %0d: bytes written past the frame", rec.entry,
                                   rec.seq()));
    end

    // the frame bursts of this entry since its last status write, all answered before it
    status_burst = -1;
    for (int i = u_memory.bursts.size() - 1; i >= int'(first_burst); i--) begin
      if (u_memory.bursts[i].addr == base + STATUS_OFFSET) begin
        status_burst = i;
        break;
      end
    end
    check(status_burst >= 0, "status burst not found");
    if (status_burst >= 0 && rec.flag(F_HAS_DATA)) begin
      int unsigned     from;
      int unsigned     seen;
      int unsigned     write_beats;
      longint unsigned issued;
      write_beats = (rec.length() + WRITE_BEAT_BYTES - 1) / WRITE_BEAT_BYTES;
      from = last_status_burst.exists(base) ? last_status_burst[base] + 1 : first_burst;
      if (from < first_burst) from = first_burst;
      issued = u_memory.bursts[status_burst].aw_cycle;
      seen = 0;
      for (int i = from; i < status_burst; i++) begin
        longint unsigned offset;
        if ((u_memory.bursts[i].addr & ~64'h7FF) != base) continue;
        offset = u_memory.bursts[i].addr - base;
        seen++;
        check(u_memory.bursts[i].b_cycle < issued, $sformatf(
              "entry %0d seq %0d: status issued before the response of its burst at 0x%0h",
              rec.entry, rec.seq(), offset));
        check_eq(u_memory.bursts[i].len, burst_len(write_beats, offset), $sformatf(
                 "entry %0d seq %0d: length of the frame burst at 0x%0h", rec.entry, rec.seq(),
                 offset));
      end
      check_eq(seen, (write_beats + BURST_BEATS - 1) / BURST_BEATS, $sformatf(
               "entry %0d seq %0d: frame bursts", rec.entry, rec.seq()));
    end
    if (status_burst >= 0) last_status_burst[base] = status_burst;

    // a second status write into the same entry replaces one whose response was discarded
    if (records.size() != 0 && records[$].epoch == hard_epoch && records[$].entry == rec.entry)
      records[$].superseded = 1'b1;
    records.push_back(rec);
    for (int b = 0; b < ENTRY_BYTES; b++) u_memory.mem.delete(base + b);
  endfunction

  always @(posedge clk) begin
    aw_t aw;
    reset_cycles = rst_n ? 0 : reset_cycles + 1;
    if (!rst_n) begin
      aw_q.delete();
    end else begin
      if (slot_ingest) slot_beats++;
      if (awvalid && awready) begin
        aw.addr = awaddr;
        aw.len = awlen;
        aw_q.push_back(aw);
      end
      if (bvalid && bready) begin
        if (aw_q.size() == 0) begin
          fail("axi: response without an address");
        end else begin
          aw = aw_q.pop_front();
          if (aw.addr[10:0] == 11'(STATUS_OFFSET)) status_response_cycle = cycle;
          if (aw.addr[10:0] == 11'(STATUS_OFFSET) && bresp == 2'd0) capture(aw.addr);
        end
      end
      if (irq && !irq_prev) begin
        irq_rise_cycle = cycle;
        irq_rise_beats = slot_beats;
        irq_rises++;
      end
      if (!irq && irq_prev) irq_fall_cycle = cycle;
      if (apb_log_on && psel && penable) begin
        apb_access_t access;
        access.cycle = cycle;
        access.addr = paddr;
        access.write = pwrite;
        access.data = pwrite ? pwdata : prdata;
        apb_log.push_back(access);
      end
    end
    irq_prev = irq && rst_n;
  end

  // records that count: the last write of each entry
  function automatic void final_records(ref top_record list[$]);
    list.delete();
    foreach (records[i]) if (!records[i].superseded) list.push_back(records[i]);
  endfunction

  function automatic int unsigned records_valid();
    int unsigned n;
    n = 0;
    foreach (records[i]) if (!records[i].superseded && records[i].epoch == hard_epoch) n++;
    return n;
  endfunction

  // register access
  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    logic slverr;
    u_apb.write(addr, data, 4'hF, slverr);
    check_eq(slverr, 0, $sformatf("pslverr on the write to 0x%03h", addr));
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    logic slverr;
    u_apb.read(addr, data, slverr);
    check_eq(slverr, 0, $sformatf("pslverr on the read of 0x%03h", addr));
  endtask

  task automatic reg_check(input logic [11:0] addr, input logic [31:0] mask,
                           input logic [31:0] expected, input string name);
    logic [31:0] data;
    reg_read(addr, data);
    check((data & mask) == expected, $sformatf(
          "%s: read 0x%08h under mask 0x%08h, expected 0x%08h", name, data, mask, expected));
  endtask

  task automatic reg_wait(input logic [11:0] addr, input logic [31:0] mask,
                          input logic [31:0] value, input longint unsigned timeout,
                          input string name);
    logic [31:0] data;
    longint unsigned start;
    start = cycle;
    do begin
      reg_read(addr, data);
      if ((data & mask) == value) break;
      wait_cycles(20);
    end while (cycle - start < timeout);
    check((data & mask) == value, $sformatf(
          "%s not reached in %0d cycles (read 0x%08h)", name, timeout, data));
  endtask

  task automatic apb_idle();
    while (u_apb.completed != u_apb.issued) @(posedge clk);
  endtask

  // software side of the ring: frees every entry the DMA has completed
  task automatic ring_consumer();
    forever begin
      logic [31:0] wr;
      rng = rng_next(rng);
      wait_cycles(64 + rng % 256);
      if (consumer_on && rst_n) begin
        consumer_busy = 1'b1;
        reg_read(REG_RING_WR_IDX, wr);
        if (consumer_on && rst_n && wr[15:0] != 16'(ring_rd)) begin
          reg_write(REG_RING_RD_IDX, wr);
          ring_rd = wr[15:0];
        end
        consumer_busy = 1'b0;
      end
    end
  endtask

  task automatic consumer_stop();
    consumer_on = 1'b0;
    while (consumer_busy) @(posedge clk);
    apb_idle();
  endtask

  task automatic setup_ring(input int unsigned entries);
    ring_entries = entries;
    ring_rd = 0;
    reg_write(REG_RING_BASE_LO, 32'(ring_base));
    reg_write(REG_RING_BASE_HI, 32'(ring_base >> 32));
    reg_write(REG_RING_ENTRIES, entries);
  endtask

  task automatic push_job(input job_t job);
    reg_write(REG_JOB_CFG, {job.id, 11'd0, 5'(job.limit), 2'd0, 1'(job.early), 1'(job.rate), 2'd0,
                            2'(job.mode)});
    reg_write(REG_JOB_LLR, {4'd0, 12'(job.erase), 8'd0, 8'(job.scale)});
    reg_write(REG_JOB_COUNT, job.count);
    reg_write(REG_JOB_CMD, CMD_PUSH);
  endtask

  function automatic job_t make_job(input logic [7:0] id, input int limit, input int early,
                                    input int scale, input int erase, input int count,
                                    input int mode = MODE_M16, input int rate = RATE_12);
    job_t job;
    job.id = id;
    job.mode = mode;
    job.rate = rate;
    job.early = early;
    job.limit = limit;
    job.scale = scale;
    job.erase = erase;
    job.count = count;
    return job;
  endfunction

  // record checks. With aperture 0 alone and its beats in order no aperture is ever absent, so
  // every record has ABSENT 0 unless a test clears this.
  localparam int unsigned STATUS_ABSENT = 'h11;
  bit absent_allowed = 1'b0;

  function automatic void expected_status(input job_t job, input int unsigned seq,
                                          input int iters, input bit crc, input int ovf,
                                          input logic [31:0] extra, input bit has_data,
                                          ref logic [7:0] status[STATUS_BYTES]);
    logic [31:0] flags;
    bit good;
    good = crc && ovf == 0 && extra == 0 && has_data;
    flags = extra | 32'(good) << F_GOOD | 32'(crc) << F_CRC_OK | 32'(ovf != 0) << F_OVERFLOW |
        32'(has_data) << F_HAS_DATA;
    status = '{default: 8'h00};
    {status[1], status[0]} = 16'(seq);
    status[2] = job.id;
    status[3] = 8'(job.mode | job.rate << 4 | job.early << 5);
    status[4] = 8'(iters);
    status[5] = 8'(job.limit);
    {status[7], status[6]} = 16'(ovf);
    {status[11], status[10], status[9], status[8]} = flags;
    {status[13], status[12]} = 16'(has_data ? frame_bytes(job.rate) : 0);
    {status[15], status[14]} = 16'(job.erase);
    status[16] = 8'(job.scale);
  endfunction

  function automatic void compare_status(input top_record rec, input logic [7:0] expected[STATUS_BYTES],
                                         input string what);
    int wrong;
    wrong = 0;
    for (int b = 0; b < STATUS_BYTES; b++) begin
      if (rec.status[b] != expected[b]) begin
        if (wrong < 6)
          $display("%s: status byte 0x%02h got 0x%02h, expected 0x%02h", what, b, rec.status[b],
                   expected[b]);
        wrong++;
      end
    end
    check_eq(wrong, 0, $sformatf("%s: status record bytes differing from the model", what));
  endfunction

  function automatic int bytes_differing(input logic [7:0] got[], input logic [7:0] expected[]);
    int wrong;
    if (got.size() != expected.size()) return -1;
    wrong = 0;
    foreach (got[i]) if (got[i] !== expected[i]) wrong++;
    return wrong;
  endfunction

  // a decoded codeword: status, decisions bit-exact, and the user data when good
  function automatic void check_decoded(input top_record rec, input top_frame frame,
                                        input job_t job, input int unsigned seq,
                                        input string what);
    logic [7:0] status[STATUS_BYTES];
    if (!frame.decoded) frame.decode(job);
    expected_status(job, seq, frame.iters, frame.crc, frame.ovf, 32'h0, 1'b1, status);
    compare_status(rec, status, what);
    check_eq(bytes_differing(rec.data, frame.decided), 0, $sformatf(
             "%s: frame bytes differing from the model's decisions", what));
    if (rec.flag(F_GOOD))
      check_eq(bytes_differing(rec.data, frame.user), 0, $sformatf(
               "%s: good frame bytes differing from the encoded data", what));
  endfunction

  // rules every record keeps, whatever happened to its codeword
  function automatic void check_invariants(input top_record rec);
    logic [31:0] flags;
    string       what;
    flags = rec.flags();
    what = $sformatf("entry %0d seq %0d", rec.entry, rec.seq());
    check((flags & ~FLAGS_DEFINED) == 0, $sformatf("%s: reserved FLAGS bits 0x%08h", what, flags));
    for (int b = STATUS_ABSENT + 1; b < STATUS_BYTES; b++) begin
      if (rec.status[b] != 0) begin
        fail($sformatf("%s: reserved status byte 0x%02h is 0x%02h", what, b, rec.status[b]));
        break;
      end
    end
    check((rec.status[STATUS_ABSENT] & ~8'((1 << N_APERTURE) - 1)) == 0, $sformatf(
          "%s: ABSENT 0x%02h names an aperture the build does not have", what,
          rec.status[STATUS_ABSENT]));
    if (!absent_allowed)
      check_eq(rec.status[STATUS_ABSENT], 0, $sformatf("%s: ABSENT with aperture 0 alone in order",
                                                       what));
    if (flags[F_GOOD])
      check(flags[F_CRC_OK] && flags[F_HAS_DATA] && (flags & 32'h1F4) == 0, $sformatf(
            "%s: good without a passing CRC, with data and no error flag (FLAGS 0x%03h)", what,
            flags));
    check_eq(rec.length(), flags[F_HAS_DATA] ? frame_bytes(rec.rate()) : 0, $sformatf(
             "%s: LENGTH", what));
    if (flags[F_LOST_RESET]) begin
      check_eq(flags, FLAGS_LOST, $sformatf("%s: lost-to-reset FLAGS", what));
      for (int b = 2; b < STATUS_BYTES; b++) begin
        if ((b < 8 || b > 11) && rec.status[b] != 0) begin
          fail($sformatf("%s: lost-to-reset record byte 0x%02h is 0x%02h", what, b,
                         rec.status[b]));
          break;
        end
      end
    end
  endfunction

  // records of one hard-reset epoch: contiguous sequence numbers from first_seq, ring order
  function automatic void check_sequence(input int unsigned epoch, input int unsigned first_seq,
                                         input int unsigned expected_count, ref top_record list[$]);
    top_record all[$];
    int unsigned n;
    final_records(all);
    list.delete();
    foreach (all[i]) if (all[i].epoch == epoch) list.push_back(all[i]);
    n = 0;
    foreach (list[i]) begin
      check_invariants(list[i]);
      check_eq(list[i].seq(), 16'(first_seq + i), $sformatf("record %0d of the run: SEQ", i));
      check_eq(list[i].entry, i % ring_entries, $sformatf("record %0d of the run: ring entry", i));
      n++;
    end
    check_eq(n, expected_count, "records in the run");
  endfunction

  // frame index of a record's bytes among frames[from ..], or -1
  function automatic int match_frame(input top_record rec, ref top_frame frames[$],
                                     input int from);
    for (int f = from; f < frames.size(); f++) begin
      if (frames[f] != null && bytes_differing(rec.data, frames[f].user) == 0) return f;
    end
    return -1;
  endfunction

  task automatic wait_records(input int unsigned count, input longint unsigned timeout,
                              input string what);
    longint unsigned start;
    start = cycle;
    while (records_valid() < count && cycle - start < timeout) @(posedge clk);
    check(records_valid() >= count, $sformatf(
          "%s: %0d of %0d records after %0d cycles", what, records_valid(), count, timeout));
  endtask

  // marker correlation of a frame at its expected position
  function automatic int marker_hits(input top_frame frame);
    int hits;
    hits = 0;
    for (int j = 0; j < MARKER_SYMS; j++) begin
      int slot;
      int beat;
      slot = apz_m_marker_slot(frame.shape.m_log2, j);
      beat = j * frame.shape.symbol_beats + slot / LANES;
      if (apz_m_rx_count(frame.h, beat, slot % LANES) != 0 &&
          apz_m_rx_erased(frame.h, beat, slot % LANES) == 0)
        hits++;
    end
    return hits;
  endfunction

  // sync thresholds of a PPM order, written to its own byte lane, with the reset loss count
  task automatic set_sync(input int mode);
    logic slverr;
    u_apb.write(REG_SYNC_ACQ, 32'(acq_threshold(mode)) << (8 * mode), 4'(1 << mode), slverr);
    check_eq(slverr, 0, "pslverr on the write to SYNC_ACQ");
    u_apb.write(REG_SYNC_LOCK, 32'(lock_threshold(mode)) << (8 * mode), 4'(1 << mode), slverr);
    check_eq(slverr, 0, "pslverr on the write to SYNC_LOCK");
    reg_write(REG_SYNC_CFG, 32'(LOSS_COUNT << 16));
  endtask
