module tb_gate_decode;

  // sizes of the vector arrays: 7 frames of 1,255 bytes, or 65,536 slot beats
  localparam integer MAX_FRAMES = 7;
  localparam integer MAX_USER_BEATS = (1255 + 7) / 8;
  localparam integer MAX_INPUT = 65536;
  localparam integer SETUP_WORDS = 8;

  // ring layout
  localparam integer RING_ENTRIES = 8;
  localparam integer ENTRY_WORDS = 2048 / 16;
  localparam integer STATUS_WORD = 12'h7E0 / 16;
  localparam integer RING_WORDS = RING_ENTRIES * ENTRY_WORDS;
  localparam [39:0] RING_BASE = 40'h00_0010_0000;

  localparam [31:0] CTRL_ENABLE = 32'h1;
  localparam [31:0] CTRL_LOOPBACK = 32'h2;
  localparam [31:0] IRQ_RECORD = 32'h1;
  localparam [31:0] IRQ_JOB_END = 32'h2;
  localparam [31:0] IRQ_LOCK = 32'h8;
  localparam [31:0] FLAG_GOOD = 32'h1;
  localparam [31:0] FLAG_CRC_OK = 32'h2;
  localparam [31:0] FLAG_OVERFLOW = 32'h4;
  localparam [31:0] FLAG_HAS_DATA = 32'h200;

  // the case, as the vector generator writes it
  reg     [ 31:0] params;
  reg     [ 31:0] job_cfg;
  reg     [ 31:0] job_llr;
  reg             slot_input;
  reg     [  3:0] pulse;
  integer         frames;
  integer         frame_beats;
  integer         frame_bytes;
  integer         user_beats;
  reg     [  7:0] last_keep;
  integer         input_words;
  integer         cycle_limit = 32'h7FFF_FFFF;
  reg     [ 31:0] expected   [0:MAX_FRAMES-1];
  reg     [ 79:0] input_word [0:MAX_INPUT-1];
  reg     [ 63:0] decided    [0:MAX_FRAMES*MAX_USER_BEATS-1];

  reg             clk = 1'b0;
  reg             rst_n = 1'b0;

  reg             apb_psel = 1'b0;
  reg             apb_penable = 1'b0;
  reg             apb_pwrite = 1'b0;
  reg     [ 11:0] apb_paddr = 12'h000;
  reg     [ 31:0] apb_pwdata = 32'h0;
  reg     [  3:0] apb_pstrb = 4'h0;

  reg             slot_tvalid = 1'b0;
  reg     [ 63:0] slot_tdata = 64'h0;
  reg     [ 31:0] slot_tuser = 32'h0;
  reg             data_tvalid = 1'b0;
  reg     [ 63:0] data_tdata = 64'h0;
  reg     [  7:0] data_tkeep = 8'h0;
  reg             data_tlast = 1'b0;
  reg             m_awready = 1'b1;
  reg             m_wready = 1'b0;
  reg             m_bvalid = 1'b0;

  wire    [  3:0] ap_tready;
  wire            data_tready;
  wire            tx_tvalid;
  wire    [ 63:0] tx_tdata;
  wire            tx_tlast;
  wire            m_awvalid;
  wire    [ 39:0] m_awaddr;
  wire    [  7:0] m_awlen;
  wire    [  2:0] m_awsize;
  wire    [  1:0] m_awburst;
  wire    [  3:0] m_awid;
  wire    [  3:0] m_awcache;
  wire    [  2:0] m_awprot;
  wire            m_wvalid;
  wire    [127:0] m_wdata;
  wire    [ 15:0] m_wstrb;
  wire            m_wlast;
  wire            m_bready;
  wire            apb_pready;
  wire    [ 31:0] apb_prdata;
  wire            apb_pslverr;
  wire            irq;

  integer         errors = 0;
  integer         cycle = 0;

  always #5 clk = ~clk;

  apz_scppm u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_ap_tvalid  ({3'b000, slot_tvalid}),
      .o_ap_tready  (ap_tready),
      .i_ap_tdata   ({192'h0, slot_tdata}),
      .i_ap_tuser   ({96'h0, slot_tuser}),
      .i_data_tvalid(data_tvalid),
      .o_data_tready(data_tready),
      .i_data_tdata (data_tdata),
      .i_data_tkeep (data_tkeep),
      .i_data_tlast (data_tlast),
      .o_tx_tvalid  (tx_tvalid),
      .i_tx_tready  (1'b1),
      .o_tx_tdata   (tx_tdata),
      .o_tx_tlast   (tx_tlast),
      .o_m_awvalid  (m_awvalid),
      .i_m_awready  (m_awready),
      .o_m_awaddr   (m_awaddr),
      .o_m_awlen    (m_awlen),
      .o_m_awsize   (m_awsize),
      .o_m_awburst  (m_awburst),
      .o_m_awid     (m_awid),
      .o_m_awcache  (m_awcache),
      .o_m_awprot   (m_awprot),
      .o_m_wvalid   (m_wvalid),
      .i_m_wready   (m_wready),
      .o_m_wdata    (m_wdata),
      .o_m_wstrb    (m_wstrb),
      .o_m_wlast    (m_wlast),
      .i_m_bvalid   (m_bvalid),
      .o_m_bready   (m_bready),
      .i_m_bresp    (2'b00),
      .i_m_bid      (4'h0),
      .i_apb_psel   (apb_psel),
      .i_apb_penable(apb_penable),
      .i_apb_pwrite (apb_pwrite),
      .i_apb_paddr  (apb_paddr),
      .i_apb_pwdata (apb_pwdata),
      .i_apb_pstrb  (apb_pstrb),
      .i_apb_pprot  (3'b000),
      .o_apb_pready (apb_pready),
      .o_apb_prdata (apb_prdata),
      .o_apb_pslverr(apb_pslverr),
      .o_irq        (irq)
  );

  string          vector_dir;
  integer         records_seen = 0;

  task automatic fail(input string message);
    begin
      errors = errors + 1;
      if (errors <= 20) $display("gate-decode: FAIL cycle %0d: %0s", cycle, message);
    end
  endtask

  // cycle watchdog
  always @(posedge clk) begin
    cycle = cycle + 1;
    if (cycle > cycle_limit) begin
      $display("gate-decode: FAIL, watchdog after %0d cycles with %0d errors", cycle, errors);
      $fatal(1, "gate-decode: watchdog");
    end
  end

  // user frames into the encoder, byte k of a beat in bits 8k+7..8k
  integer beats_sent = 0;
  reg     source_on = 1'b0;

  always @(posedge clk) begin
    if (data_tvalid && data_tready === 1'b1) beats_sent = beats_sent + 1;
    if (source_on && !slot_input && beats_sent < input_words) begin
      data_tvalid <= 1'b1;
      data_tdata  <= input_word[beats_sent][63:0];
      if (beats_sent % user_beats == user_beats - 1) begin
        data_tkeep <= last_keep;
        data_tlast <= 1'b1;
      end else begin
        data_tkeep <= 8'hFF;
        data_tlast <= 1'b0;
      end
    end else begin
      data_tvalid <= 1'b0;
      data_tdata  <= 64'h0;
      data_tkeep  <= 8'h0;
      data_tlast  <= 1'b0;
    end
    if (rst_n && data_tready !== 1'b0 && data_tready !== 1'b1) fail("o_data_tready unknown");
    if (rst_n && tx_tvalid !== 1'b0) fail("o_tx_tvalid not low");
    if (source_on && ap_tready !== 4'hF) fail("o_ap_tready not high");
  end

  // received slot beats on aperture 0, driven at the falling edge, where the record count of the
  // rising edge has settled. The input takes a beat in every valid cycle, so a frame starts only
  // while at most two earlier codewords are held, to avoid a drop for want of a channel buffer.
  // The beat number counts the beats sent, so the combiner passes every beat in order.
  integer slots_sent = 0;

  always @(negedge clk) begin
    if (slot_tvalid) slots_sent = slots_sent + 1;
    if (source_on && slot_input && slots_sent < input_words
        && slots_sent / frame_beats <= records_seen + 2) begin
      slot_tvalid = 1'b1;
      slot_tdata  = input_word[slots_sent][63:0];
      slot_tuser  = {slots_sent[15:0], input_word[slots_sent][79:64]};
    end else begin
      slot_tvalid = 1'b0;
      slot_tdata  = 64'h0;
      slot_tuser  = 32'h0;
    end
  end

  // axi4 memory over the ring: W beats are taken only for an accepted address
  reg     [127:0] memory     [0:RING_WORDS-1];
  reg     [ 15:0] written    [0:RING_WORDS-1];
  reg     [ 31:0] burst_word [0:15];
  reg     [  7:0] burst_len  [0:15];
  integer         bursts = 0;
  integer         burst_head = 0;
  integer         burst_beat = 0;
  integer         responses = 0;
  integer         k;
  integer         word;
  reg     [ 39:0] offset;

  always @(posedge clk) begin
    if (rst_n) begin
      if (m_awvalid !== 1'b0 && m_awvalid !== 1'b1) fail("o_m_awvalid unknown");
      if (m_wvalid !== 1'b0 && m_wvalid !== 1'b1) fail("o_m_wvalid unknown");
      if (m_bready !== 1'b1) fail("o_m_bready not high");
    end

    if (rst_n && m_bvalid && m_bready) responses = responses - 1;

    if (rst_n && m_wvalid === 1'b1 && m_wready) begin
      word = burst_word[burst_head % 16] + burst_beat;
      if (m_wlast !== (burst_beat == burst_len[burst_head % 16]))
        fail($sformatf("WLAST %b on beat %0d of a burst of %0d", m_wlast, burst_beat,
                       burst_len[burst_head % 16] + 1));
      for (k = 0; k < 16; k = k + 1) begin
        if (m_wstrb[k]) begin
          if (written[word][k]) fail($sformatf("byte %0d of ring word %0d written twice", k, word));
          memory[word][8*k+:8] = m_wdata[8*k+:8];
          written[word][k] = 1'b1;
        end
      end
      if (word % ENTRY_WORDS == STATUS_WORD + 1 && m_wstrb[15]) records_seen = records_seen + 1;
      if (burst_beat == burst_len[burst_head % 16]) begin
        burst_beat = 0;
        burst_head = burst_head + 1;
        bursts = bursts - 1;
        responses = responses + 1;
      end else begin
        burst_beat = burst_beat + 1;
      end
    end

    if (rst_n && m_awvalid === 1'b1 && m_awready) begin
      offset = m_awaddr - RING_BASE;
      if (m_awaddr < RING_BASE || offset >= RING_WORDS * 16 || m_awaddr[3:0] != 0)
        fail($sformatf("AWADDR 0x%010h outside the ring or not aligned", m_awaddr));
      else if (offset[10:4] + m_awlen >= ENTRY_WORDS)
        fail($sformatf("burst at 0x%010h of %0d beats leaves its entry", m_awaddr, m_awlen + 1));
      if (m_awlen > 15 || m_awsize != 3'd4 || m_awburst != 2'd1 || m_awid != 4'd0
          || m_awcache != 4'b0011 || m_awprot != 3'b000)
        fail($sformatf("AW len %0d size %0d burst %0d id %0d cache %b prot %b", m_awlen,
                       m_awsize, m_awburst, m_awid, m_awcache, m_awprot));
      if (bursts >= 16) fail("more than 16 bursts waiting for data");
      burst_word[(burst_head + bursts) % 16] = offset[39:4] % RING_WORDS;
      burst_len[(burst_head + bursts) % 16]  = m_awlen;
      bursts = bursts + 1;
    end

    m_wready <= bursts != 0;
    m_bvalid <= responses != 0;
  end

  // apb transfers, driven at the falling edge and checked in the access phase
  task automatic apb_access(input reg write, input [11:0] address, input [31:0] wdata,
                            output [31:0] rdata);
    begin
      @(negedge clk);
      apb_psel    = 1'b1;
      apb_penable = 1'b0;
      apb_pwrite  = write;
      apb_paddr   = address;
      apb_pwdata  = wdata;
      apb_pstrb   = write ? 4'hF : 4'h0;
      @(negedge clk);
      apb_penable = 1'b1;
      @(negedge clk);
      rdata = apb_prdata;
      if (apb_pready !== 1'b1 || apb_pslverr !== 1'b0)
        fail($sformatf("%0s of 0x%03h: PREADY %b PSLVERR %b", write ? "write" : "read", address,
                       apb_pready, apb_pslverr));
      apb_psel    = 1'b0;
      apb_penable = 1'b0;
      apb_pwrite  = 1'b0;
      apb_pstrb   = 4'h0;
    end
  endtask

  task automatic reg_write(input [11:0] address, input [31:0] value);
    reg [31:0] ignored;
    apb_access(1'b1, address, value, ignored);
  endtask

  task automatic reg_check(input [11:0] address, input [31:0] mask, input [31:0] value,
                           input string name);
    reg [31:0] data;
    begin
      apb_access(1'b0, address, 32'h0, data);
      if ((data & mask) !== value)
        fail($sformatf("%0s reads 0x%08h, expected 0x%08h under mask 0x%08h", name, data, value,
                       mask));
    end
  endtask

  // polls a register field until it holds the value, or fails after the timeout
  task automatic reg_wait(input [11:0] address, input [31:0] mask, input [31:0] value,
                          input integer timeout, input string name);
    reg     [31:0] data;
    integer        start;
    begin
      start = cycle;
      apb_access(1'b0, address, 32'h0, data);
      while ((data & mask) !== value && cycle - start < timeout) begin
        repeat (64) @(negedge clk);
        apb_access(1'b0, address, 32'h0, data);
      end
      if ((data & mask) !== value)
        fail($sformatf("%0s: 0x%08h after %0d cycles, expected 0x%08h", name, data & mask,
                       cycle - start, value));
      else $display("gate-decode: %0s in cycle %0d", name, cycle);
    end
  endtask

  // the ring entry of frame f holds the model's decisions, the status record and nothing else
  reg [7:0] status[0:31];
  reg [7:0] expected_status[0:31];

  task check_entry(input integer f);
    integer base;
    integer b;
    integer wrong_data;
    integer wrong_mask;
    integer wrong_status;
    reg [31:0] flags;
    reg [ 7:0] got;
    reg [ 7:0] model;
    reg        was_written;
    begin
      base = f * ENTRY_WORDS;
      wrong_data = 0;
      wrong_mask = 0;
      for (b = 0; b < STATUS_WORD * 16; b = b + 1) begin
        got = memory[base+b/16][8*(b%16)+:8];
        was_written = written[base+b/16][b%16];
        if (b < frame_bytes) begin
          model = decided[f*user_beats+b/8][8*(b%8)+:8];
          if (!was_written) wrong_mask = wrong_mask + 1;
          else if (got !== model) begin
            if (wrong_data < 4)
              $display("gate-decode: frame %0d byte %0d is 0x%02h, the model decides 0x%02h", f,
                       b, got, model);
            wrong_data = wrong_data + 1;
          end
        end else if (was_written) wrong_mask = wrong_mask + 1;
      end
      if (wrong_data != 0) fail($sformatf("frame %0d: %0d decoded bytes differ", f, wrong_data));
      if (wrong_mask != 0)
        fail($sformatf("frame %0d: %0d bytes written outside the frame or missing", f, wrong_mask));

      // status record as specified for the frame and its job
      flags = FLAG_HAS_DATA;
      if (expected[f][8]) flags = flags | FLAG_CRC_OK;
      if (expected[f][31:16] != 0) flags = flags | FLAG_OVERFLOW;
      if (expected[f][8] && expected[f][31:16] == 0) flags = flags | FLAG_GOOD;
      for (b = 0; b < 32; b = b + 1) begin
        status[b] = memory[base+STATUS_WORD+b/16][8*(b%16)+:8];
        expected_status[b] = 8'h00;
        if (written[base+STATUS_WORD+b/16][b%16] !== 1'b1)
          fail($sformatf("frame %0d: status byte %0d not written", f, b));
      end
      expected_status[0]  = f[7:0];
      expected_status[1]  = f[15:8];
      expected_status[2]  = job_cfg[31:24];
      expected_status[3]  = job_cfg[7:0] & 8'h33;
      expected_status[4]  = expected[f][7:0];
      expected_status[5]  = 8'(job_cfg[12:8]);
      expected_status[6]  = expected[f][23:16];
      expected_status[7]  = expected[f][31:24];
      expected_status[8]  = flags[7:0];
      expected_status[9]  = flags[15:8];
      expected_status[10] = flags[23:16];
      expected_status[11] = flags[31:24];
      expected_status[12] = frame_bytes[7:0];
      expected_status[13] = frame_bytes[15:8];
      expected_status[14] = job_llr[23:16];
      expected_status[15] = 8'(job_llr[27:24]);
      expected_status[16] = job_llr[7:0];
      wrong_status = 0;
      for (b = 0; b < 32; b = b + 1) begin
        if (status[b] !== expected_status[b]) begin
          $display("gate-decode: frame %0d status byte 0x%02h is 0x%02h, expected 0x%02h", f, b,
                   status[b], expected_status[b]);
          wrong_status = wrong_status + 1;
        end
      end
      if (wrong_status != 0) fail($sformatf("frame %0d: %0d status bytes differ", f, wrong_status));
      else
        $display("gate-decode: frame %0d decoded, %0d iterations, %0d overflowed, flags 0x%03h",
                 f, status[4], {status[7], status[6]}, {status[9], status[8]});
    end
  endtask

  // vector files, each read up to its array size and checked for the word count of the case
  integer vector_file;
  integer vector_count;
  reg [79:0] vector_value;

  task automatic open_vectors(input string name);
    begin
      vector_file = $fopen({vector_dir, "/", name}, "r");
      if (vector_file == 0) begin
        $display("gate-decode: FAIL, cannot read %0s/%0s", vector_dir, name);
        $fatal(1, "gate-decode: no vectors");
      end
      vector_count = 0;
    end
  endtask

  task automatic check_count(input string name, input integer count);
    begin
      $fclose(vector_file);
      if (vector_count != count) begin
        $display("gate-decode: FAIL, %0s/%0s holds %0d words, expected %0d", vector_dir, name,
                 vector_count, count);
        $fatal(1, "gate-decode: vectors do not match their setup");
      end
    end
  endtask

  integer f;
  integer w;
  integer good;
  integer overflowed;
  reg [31:0] setup[0:SETUP_WORDS+MAX_FRAMES-1];

  initial begin
    if (!$value$plusargs("vectors=%s", vector_dir)) begin
      $display("gate-decode: FAIL, +vectors= names the folder of the vector files");
      $fatal(1, "gate-decode: no vectors");
    end

    // the case and the model's results
    open_vectors("setup.hex");
    while (vector_count < SETUP_WORDS + MAX_FRAMES
           && $fscanf(vector_file, "%h", vector_value) == 1) begin
      setup[vector_count] = vector_value[31:0];
      vector_count = vector_count + 1;
    end
    if (vector_count < SETUP_WORDS) check_count("setup.hex", SETUP_WORDS);
    params = setup[0];
    job_cfg = setup[1];
    job_llr = setup[2];
    slot_input = setup[3][31];
    pulse = setup[3][19:16];
    frames = setup[3][15:0];
    frame_beats = setup[4];
    frame_bytes = setup[5];
    input_words = setup[6];
    cycle_limit = setup[7];
    user_beats = (frame_bytes + 7) / 8;
    last_keep = frame_bytes % 8 == 0 ? 8'hFF : 8'((1 << (frame_bytes % 8)) - 1);
    if (frames < 1 || frames > MAX_FRAMES || frame_bytes < 1 || user_beats > MAX_USER_BEATS
        || input_words > MAX_INPUT || frame_beats < 1) begin
      $display("gate-decode: FAIL, %0d frames of %0d bytes and %0d input words exceed the arrays",
               frames, frame_bytes, input_words);
      $fatal(1, "gate-decode: vectors too large");
    end
    check_count("setup.hex", SETUP_WORDS + frames);
    good = 0;
    overflowed = 0;
    for (f = 0; f < frames; f = f + 1) begin
      expected[f] = setup[SETUP_WORDS+f];
      if (expected[f][8] && expected[f][31:16] == 0) good = good + 1;
      if (expected[f][31:16] != 0) overflowed = overflowed + 1;
    end

    open_vectors("input.hex");
    while (vector_count < MAX_INPUT && $fscanf(vector_file, "%h", vector_value) == 1) begin
      input_word[vector_count] = vector_value;
      vector_count = vector_count + 1;
    end
    check_count("input.hex", input_words);
    open_vectors("decided.hex");
    while (vector_count < MAX_FRAMES * MAX_USER_BEATS
           && $fscanf(vector_file, "%h", vector_value) == 1) begin
      decided[vector_count] = vector_value[63:0];
      vector_count = vector_count + 1;
    end
    check_count("decided.hex", frames * user_beats);

    for (w = 0; w < RING_WORDS; w = w + 1) begin
      memory[w]  = 128'h0;
      written[w] = 16'h0;
    end

    repeat (16) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    // the build the vectors were made for
    reg_check(12'h000, 32'hFFFF_FFFF, 32'h4150_5A01, "ID");
    reg_check(12'h004, 32'hFFFF_FFFF, params, "PARAMS");
    if (ap_tready !== 4'hF) fail("o_ap_tready not high after reset");

    // ring, job, and the encoder in loopback
    reg_write(12'h050, RING_BASE[31:0]);
    reg_write(12'h054, {24'h0, RING_BASE[39:32]});
    reg_write(12'h058, RING_ENTRIES);
    reg_write(12'h014, IRQ_RECORD);
    reg_write(12'h020, job_cfg);
    reg_write(12'h024, job_llr);
    reg_write(12'h028, frames);
    reg_write(12'h02C, 32'h1);
    reg_check(12'h030, 32'hFFFF_FFFF, {16'h0, job_cfg[31:24], 8'h01}, "JOB_STATUS after the push");
    if (slot_input) begin
      reg_write(12'h008, CTRL_ENABLE);
    end else begin
      reg_write(12'h008, CTRL_ENABLE | CTRL_LOOPBACK);
      reg_write(12'h070, {16'h0, pulse, 3'd0, job_cfg[4], 2'd0, job_cfg[1:0], 4'h1});
    end
    source_on = 1'b1;
    $display("gate-decode: %0d frames at M = %0d, rate %0s, offered on the %0s in cycle %0d",
             frames, 16 << job_cfg[1:0], job_cfg[4] ? "2/3" : "1/2",
             slot_input ? "slot input" : "user frame input", cycle);

    reg_wait(12'h00C, 32'h3, 32'h2, 4 * frame_beats, "STATUS.SYNC LOCK");
    reg_wait(12'h060, 32'hFFFF, frames, cycle_limit - cycle - 1000,
             "RING_WR_IDX at the last record");
    repeat (200) @(negedge clk);

    // frames and records
    if (slot_input && slots_sent != input_words)
      fail($sformatf("%0d slot beats taken, %0d sent", slots_sent, input_words));
    if (!slot_input && beats_sent != input_words)
      fail($sformatf("%0d user beats taken, %0d sent", beats_sent, input_words));
    if (records_seen != frames)
      fail($sformatf("%0d status records written, expected %0d", records_seen, frames));
    if (bursts != 0 || responses != 0 || m_awvalid !== 1'b0 || m_wvalid !== 1'b0)
      fail("AXI traffic after the last record");
    for (f = 0; f < frames; f = f + 1) check_entry(f);
    for (w = frames * ENTRY_WORDS; w < RING_WORDS; w = w + 1) begin
      if (written[w] != 0) fail($sformatf("ring word %0d written past the last record", w));
    end

    // indices, job, sync and counters
    reg_check(12'h060, 32'hFFFF_FFFF, frames, "RING_WR_IDX");
    reg_check(12'h038, 32'hFFFF_FFFF, frames, "NEXT_SEQ");
    reg_check(12'h03C, 32'hFFFF_FFFF, frames, "OLDEST_SEQ");
    reg_check(12'h030, 32'hFFFF_FFFF, {5'b0, 1'b1, 2'd0, job_cfg[31:24], 16'h0}, "JOB_STATUS");
    reg_check(12'h00C, 32'hFFFF_FFFF, 32'h2, "STATUS");
    reg_check(12'h100, 32'hFFFF_FFFF, 0, "CNT_DROP_CW");
    reg_check(12'h104, 32'hFFFF_FFFF, 0, "CNT_DROP_BEAT");
    reg_check(12'h108, 32'hFFFF_FFFF, 1, "CNT_LOCK");
    reg_check(12'h10C, 32'hFFFF_FFFF, 0, "CNT_LOCK_LOSS");
    reg_check(12'h110, 32'hFFFF_FFFF, 0, "CNT_CH_SEC");
    reg_check(12'h114, 32'hFFFF_FFFF, 0, "CNT_CH_DED");
    reg_check(12'h118, 32'hFFFF_FFFF, 0, "CNT_EXT_SEC");
    reg_check(12'h11C, 32'hFFFF_FFFF, 0, "CNT_EXT_DED");
    reg_check(12'h120, 32'hFFFF_FFFF, overflowed, "CNT_OVF_CW");
    reg_check(12'h124, 32'hFFFF_FFFF, good, "CNT_GOOD");
    reg_check(12'h128, 32'hFFFF_FFFF, frames - good, "CNT_FAILED");
    reg_check(12'h12C, 32'hFFFF_FFFF, 0, "CNT_WDOG");
    reg_check(12'h130, 32'hFFFF_FFFF, frames, "CNT_RECORDS");
    reg_check(12'h134, 32'hFFFF_FFFF, slot_input ? 0 : frames, "CNT_ENC_FRAMES");
    reg_check(12'h138, 32'hFFFF_FFFF, 0, "CNT_ENC_LEN_ERR");
    reg_check(12'h13C, 32'hFFFF_FFFF, 0, "CNT_AXI_ERR");
    reg_check(12'h140, 32'hFFFF_FFFF, 0, "CNT_BRESP_TIMEOUT");
    reg_check(12'h010, 32'hFFFF_FFFF, IRQ_RECORD | IRQ_JOB_END | IRQ_LOCK, "IRQ_STATUS");
    if (irq !== 1'b1) fail("o_irq not high with IRQ_STATUS.RECORD enabled");
    reg_write(12'h010, 32'h1FFF);
    @(negedge clk);
    if (irq !== 1'b0) fail("o_irq still high after the status was cleared");

    if (errors == 0) begin
      $display("gate-decode: PASS, %0d frames decoded and recorded in %0d cycles, %0d good", frames,
               cycle, good);
      $finish;
    end else begin
      $display("gate-decode: FAIL, %0d errors", errors);
      $fatal(1, "gate-decode: failed");
    end
  end

endmodule
