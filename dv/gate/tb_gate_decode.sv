module tb_gate_decode;

  parameter integer FRAMES = 3;
  parameter integer WATCHDOG_CYCLES = 150000;

  // frame and ring layout at M = 16, rate 1/2
  localparam integer FRAME_BYTES = 940;
  localparam integer FRAME_BEATS = (FRAME_BYTES + 7) / 8;
  localparam integer RING_ENTRIES = 4;
  localparam integer ENTRY_WORDS = 2048 / 16;
  localparam integer STATUS_WORD = 12'h7E0 / 16;
  localparam integer RING_WORDS = RING_ENTRIES * ENTRY_WORDS;
  localparam [39:0] RING_BASE = 40'h00_0010_0000;

  // job, encoder and control settings
  localparam [7:0] JOB_ID = 8'h5A;
  localparam integer ITER_LIMIT = 8;
  localparam integer EARLY_STOP = 1;
  localparam integer SCALE = 16;
  localparam integer ERASE = 40;
  localparam integer PULSE = 2;
  localparam [31:0] JOB_CFG = {
    JOB_ID, 11'd0, 5'(ITER_LIMIT), 2'd0, 1'(EARLY_STOP), 1'b0, 2'd0, 2'd0
  };
  localparam [31:0] JOB_LLR = {4'd0, 12'(ERASE), 8'd0, 8'(SCALE)};
  localparam [31:0] ENC_CTRL = {16'd0, 4'(PULSE), 3'd0, 1'b0, 2'd0, 2'd0, 3'd0, 1'b1};
  localparam [31:0] CTRL_ENABLE_LOOPBACK = 32'h3;
  localparam [31:0] IRQ_RECORD = 32'h1;
  localparam [31:0] IRQ_JOB_END = 32'h2;
  localparam [31:0] IRQ_LOCK = 32'h8;
  localparam [31:0] FLAG_GOOD = 32'h1;
  localparam [31:0] FLAG_CRC_OK = 32'h2;
  localparam [31:0] FLAG_OVERFLOW = 32'h4;
  localparam [31:0] FLAG_HAS_DATA = 32'h200;

  reg             clk = 1'b0;
  reg             rst_n = 1'b0;

  reg             apb_psel = 1'b0;
  reg             apb_penable = 1'b0;
  reg             apb_pwrite = 1'b0;
  reg     [ 11:0] apb_paddr = 12'h000;
  reg     [ 31:0] apb_pwdata = 32'h0;
  reg     [  3:0] apb_pstrb = 4'h0;

  reg             data_tvalid = 1'b0;
  reg     [ 63:0] data_tdata = 64'h0;
  reg     [  7:0] data_tkeep = 8'h0;
  reg             data_tlast = 1'b0;
  reg             m_awready = 1'b1;
  reg             m_wready = 1'b0;
  reg             m_bvalid = 1'b0;

  wire            slot_tready;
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
      .i_slot_tvalid(1'b0),
      .o_slot_tready(slot_tready),
      .i_slot_tdata (64'h0),
      .i_slot_tuser (16'h0),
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

  // vectors from the c model
  reg     [ 63:0] user_beat  [0:FRAMES*FRAME_BEATS-1];
  reg     [ 31:0] expected   [0:FRAMES];
  string          user_file;
  string          expect_file;

  task automatic fail(input string message);
    begin
      errors = errors + 1;
      if (errors <= 20) $display("gate-decode: FAIL cycle %0d: %0s", cycle, message);
    end
  endtask

  // cycle watchdog
  always @(posedge clk) begin
    cycle = cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("gate-decode: FAIL, watchdog after %0d cycles with %0d errors", cycle, errors);
      $fatal(1, "gate-decode: watchdog");
    end
  end

  // user frames into the encoder, byte k of a beat in bits 8k+7..8k
  integer beats_sent = 0;
  reg     source_on = 1'b0;

  always @(posedge clk) begin
    if (data_tvalid && data_tready === 1'b1) beats_sent = beats_sent + 1;
    if (source_on && beats_sent < FRAMES * FRAME_BEATS) begin
      data_tvalid <= 1'b1;
      data_tdata  <= user_beat[beats_sent];
      if (beats_sent % FRAME_BEATS == FRAME_BEATS - 1) begin
        data_tkeep <= 8'h0F;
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
    if (rst_n && tx_tvalid !== 1'b0) fail("o_tx_tvalid not low in loopback");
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
  integer         records_seen = 0;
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

  // the ring entry of frame f holds the user bytes, the status record and nothing else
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
    reg [ 7:0] sent;
    reg        was_written;
    begin
      base = f * ENTRY_WORDS;
      wrong_data = 0;
      wrong_mask = 0;
      for (b = 0; b < STATUS_WORD * 16; b = b + 1) begin
        got = memory[base+b/16][8*(b%16)+:8];
        was_written = written[base+b/16][b%16];
        sent = user_beat[f*FRAME_BEATS+b/8][8*(b%8)+:8];
        if (b < FRAME_BYTES) begin
          if (!was_written) wrong_mask = wrong_mask + 1;
          else if (got !== sent) begin
            if (wrong_data < 4)
              $display("gate-decode: frame %0d byte %0d is 0x%02h, sent 0x%02h", f, b, got, sent);
            wrong_data = wrong_data + 1;
          end
        end else if (was_written) wrong_mask = wrong_mask + 1;
      end
      if (wrong_data != 0) fail($sformatf("frame %0d: %0d decoded bytes differ", f, wrong_data));
      if (wrong_mask != 0)
        fail($sformatf("frame %0d: %0d bytes written outside the frame or missing", f, wrong_mask));

      // status record as specified for the frame and its job
      flags = FLAG_HAS_DATA;
      if (expected[f+1][8]) flags = flags | FLAG_CRC_OK;
      if (expected[f+1][31:16] != 0) flags = flags | FLAG_OVERFLOW;
      if (expected[f+1][8] && expected[f+1][31:16] == 0) flags = flags | FLAG_GOOD;
      for (b = 0; b < 32; b = b + 1) begin
        status[b] = memory[base+STATUS_WORD+b/16][8*(b%16)+:8];
        expected_status[b] = 8'h00;
        if (written[base+STATUS_WORD+b/16][b%16] !== 1'b1)
          fail($sformatf("frame %0d: status byte %0d not written", f, b));
      end
      expected_status[0]  = f[7:0];
      expected_status[1]  = f[15:8];
      expected_status[2]  = JOB_ID;
      expected_status[3]  = 8'(EARLY_STOP << 5);
      expected_status[4]  = expected[f+1][7:0];
      expected_status[5]  = 8'(ITER_LIMIT);
      expected_status[6]  = expected[f+1][23:16];
      expected_status[7]  = expected[f+1][31:24];
      expected_status[8]  = flags[7:0];
      expected_status[9]  = flags[15:8];
      expected_status[10] = flags[23:16];
      expected_status[11] = flags[31:24];
      expected_status[12] = 8'(FRAME_BYTES);
      expected_status[13] = 8'(FRAME_BYTES >> 8);
      expected_status[14] = 8'(ERASE);
      expected_status[15] = 8'(ERASE >> 8);
      expected_status[16] = 8'(SCALE);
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
        $display("gate-decode: frame %0d decoded, %0d iterations, flags 0x%03h", f, status[4],
                 {status[9], status[8]});
    end
  endtask

  integer f;
  integer w;

  initial begin
    if (!$value$plusargs("user=%s", user_file) || !$value$plusargs("expect=%s", expect_file)) begin
      $display("gate-decode: FAIL, +user= and +expect= name the vector files");
      $fatal(1, "gate-decode: no vectors");
    end
    for (w = 0; w < FRAMES * FRAME_BEATS; w = w + 1) user_beat[w] = 64'hx;
    for (w = 0; w <= FRAMES; w = w + 1) expected[w] = 32'hx;
    $readmemh(user_file, user_beat);
    $readmemh(expect_file, expected);
    for (w = 0; w <= FRAMES; w = w + 1) begin
      if (^expected[w] === 1'bx) begin
        $display("gate-decode: FAIL, %0s has no word %0d", expect_file, w);
        $fatal(1, "gate-decode: short vectors");
      end
    end
    if (^user_beat[FRAMES*FRAME_BEATS-1] === 1'bx) begin
      $display("gate-decode: FAIL, %0s holds fewer than %0d beats", user_file,
               FRAMES * FRAME_BEATS);
      $fatal(1, "gate-decode: short vectors");
    end
    for (w = 0; w < RING_WORDS; w = w + 1) begin
      memory[w]  = 128'h0;
      written[w] = 16'h0;
    end

    repeat (16) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    // the build the vectors were made for
    reg_check(12'h000, 32'hFFFF_FFFF, 32'h4150_5A01, "ID");
    reg_check(12'h004, 32'hFFFF_FFFF, expected[0], "PARAMS");
    if (slot_tready !== 1'b1) fail("o_slot_tready not high after reset");

    // ring, loopback job and encoder
    reg_write(12'h050, RING_BASE[31:0]);
    reg_write(12'h054, {24'h0, RING_BASE[39:32]});
    reg_write(12'h058, RING_ENTRIES);
    reg_write(12'h014, IRQ_RECORD);
    reg_write(12'h020, JOB_CFG);
    reg_write(12'h024, JOB_LLR);
    reg_write(12'h028, FRAMES);
    reg_write(12'h02C, 32'h1);
    reg_check(12'h030, 32'hFFFF_FFFF, {16'h0, JOB_ID, 8'h01}, "JOB_STATUS after the push");
    reg_write(12'h008, CTRL_ENABLE_LOOPBACK);
    reg_write(12'h070, ENC_CTRL);
    source_on = 1'b1;
    $display("gate-decode: %0d user frames offered in cycle %0d", FRAMES, cycle);

    reg_wait(12'h00C, 32'h3, 32'h2, 4 * 3812, "STATUS.SYNC LOCK");
    reg_wait(12'h060, 32'hFFFF, FRAMES, WATCHDOG_CYCLES - cycle - 1000,
             "RING_WR_IDX at the last record");
    repeat (200) @(negedge clk);

    // frames, records and counters
    if (beats_sent != FRAMES * FRAME_BEATS)
      fail($sformatf("%0d user beats taken, %0d sent", beats_sent, FRAMES * FRAME_BEATS));
    if (records_seen != FRAMES)
      fail($sformatf("%0d status records written, expected %0d", records_seen, FRAMES));
    if (bursts != 0 || responses != 0 || m_awvalid !== 1'b0 || m_wvalid !== 1'b0)
      fail("AXI traffic after the last record");
    for (f = 0; f < FRAMES; f = f + 1) check_entry(f);
    for (w = FRAMES * ENTRY_WORDS; w < RING_WORDS; w = w + 1) begin
      if (written[w] != 0) fail($sformatf("ring word %0d written past the last record", w));
    end
    reg_check(12'h060, 32'hFFFF_FFFF, FRAMES, "RING_WR_IDX");
    reg_check(12'h038, 32'hFFFF_FFFF, FRAMES, "NEXT_SEQ");
    reg_check(12'h03C, 32'hFFFF_FFFF, FRAMES, "OLDEST_SEQ");
    reg_check(12'h030, 32'hFFFF_FFFF, {5'b0, 1'b1, 2'd0, JOB_ID, 16'h0}, "JOB_STATUS");
    reg_check(12'h00C, 32'hFFFF_FFFF, 32'h2, "STATUS");
    reg_check(12'h108, 32'hFFFF_FFFF, 1, "CNT_LOCK");
    reg_check(12'h10C, 32'hFFFF_FFFF, 0, "CNT_LOCK_LOSS");
    reg_check(12'h100, 32'hFFFF_FFFF, 0, "CNT_DROP_CW");
    reg_check(12'h124, 32'hFFFF_FFFF, FRAMES, "CNT_GOOD");
    reg_check(12'h128, 32'hFFFF_FFFF, 0, "CNT_FAILED");
    reg_check(12'h130, 32'hFFFF_FFFF, FRAMES, "CNT_RECORDS");
    reg_check(12'h134, 32'hFFFF_FFFF, FRAMES, "CNT_ENC_FRAMES");
    reg_check(12'h138, 32'hFFFF_FFFF, 0, "CNT_ENC_LEN_ERR");
    reg_check(12'h010, 32'hFFFF_FFFF, IRQ_RECORD | IRQ_JOB_END | IRQ_LOCK, "IRQ_STATUS");
    if (irq !== 1'b1) fail("o_irq not high with IRQ_STATUS.RECORD enabled");
    reg_write(12'h010, 32'h1FFF);
    @(negedge clk);
    if (irq !== 1'b0) fail("o_irq still high after the status was cleared");

    if (errors == 0) begin
      $display("gate-decode: PASS, %0d frames decoded and recorded in %0d cycles", FRAMES, cycle);
      $finish;
    end else begin
      $display("gate-decode: FAIL, %0d errors", errors);
      $fatal(1, "gate-decode: failed");
    end
  end

endmodule
