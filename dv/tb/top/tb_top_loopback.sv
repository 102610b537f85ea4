module tb_top_loopback;
  import apz_tb_pkg::*;
  import apz_model_pkg::*;

  // register map of the interface specification
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_PARAMS = 12'h004;
  localparam logic [11:0] A_CTRL = 12'h008;
  localparam logic [11:0] A_STATUS = 12'h00C;
  localparam logic [11:0] A_IRQ_STATUS = 12'h010;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] A_UNMAPPED = 12'h018;
  localparam logic [11:0] A_JOB_CFG = 12'h020;
  localparam logic [11:0] A_JOB_LLR = 12'h024;
  localparam logic [11:0] A_JOB_COUNT = 12'h028;
  localparam logic [11:0] A_JOB_CMD = 12'h02C;
  localparam logic [11:0] A_JOB_STATUS = 12'h030;
  localparam logic [11:0] A_NEXT_SEQ = 12'h038;
  localparam logic [11:0] A_OLDEST_SEQ = 12'h03C;
  localparam logic [11:0] A_SYNC_CFG = 12'h040;
  localparam logic [11:0] A_RING_BASE_LO = 12'h050;
  localparam logic [11:0] A_RING_BASE_HI = 12'h054;
  localparam logic [11:0] A_RING_WR_IDX = 12'h060;
  localparam logic [11:0] A_ENC_CTRL = 12'h070;
  localparam logic [11:0] A_CNT_DROP_CW = 12'h100;
  localparam logic [11:0] A_CNT_DROP_BEAT = 12'h104;
  localparam logic [11:0] A_CNT_LOCK = 12'h108;
  localparam logic [11:0] A_CNT_GOOD = 12'h124;
  localparam logic [11:0] A_CNT_FAILED = 12'h128;
  localparam logic [11:0] A_CNT_RECORDS = 12'h130;
  localparam logic [11:0] A_CNT_ENC_FRAMES = 12'h134;
  localparam logic [11:0] A_CNT_ENC_LEN_ERR = 12'h138;

  localparam logic [31:0] ID_VALUE = 32'h4150_5A01;
  localparam logic [31:0] JOB_LLR_RESET = 32'h0028_0010;
  localparam logic [31:0] SYNC_CFG_RESET = 32'h0003_0D10;

  // default build: NZ_MAX 4, LLR_W 7, SM_W 8, N_OUTER 8, WIN_LEN 32
  localparam int unsigned NZ_MAX = 4;
  localparam int unsigned LLR_W = 7;
  localparam int unsigned SM_W = 8;
  localparam int unsigned N_OUTER = 8;
  localparam int unsigned WIN_LEN = 32;
  localparam logic [31:0] PARAMS_VALUE = {
    2'b0, 6'(WIN_LEN), 3'b0, 5'(N_OUTER), 4'b0, 4'(SM_W), 4'(LLR_W), 4'(NZ_MAX)
  };

  // loopback run at M = 16, rate 1/2
  localparam int unsigned FRAMES = 3;
  localparam int unsigned M_LOG2 = 4;
  localparam int unsigned ITER_LIMIT = 8;
  localparam int unsigned EARLY_STOP = 1;
  localparam int unsigned SCALE = 16;
  localparam int unsigned ERASE = 40;
  localparam int unsigned PULSE = 2;
  localparam logic [7:0] JOB_ID = 8'h5A;
  localparam longint unsigned RING_BASE = 64'h0010_0000;
  localparam int unsigned ENTRY_BYTES = 2048;
  localparam int unsigned RECORD_OFFSET = 'h7E0;
  localparam int unsigned RECORD_BYTES = 32;
  localparam int unsigned ACQ_THR_M16 = 16;
  localparam int unsigned LOCK_THR_M16 = 13;
  localparam int unsigned LOSS_COUNT = 3;
  localparam int unsigned SYNC_LOCK = 2;
  localparam int unsigned LOCK_TIMEOUT = 40_000;
  localparam int unsigned RECORD_TIMEOUT = 300_000;

  localparam int unsigned IRQ_RECORD = 0;
  localparam int unsigned IRQ_JOB_END = 1;
  localparam int unsigned IRQ_LOCK = 3;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;

  logic         slot_tvalid;
  logic         slot_tready;
  logic [ 63:0] slot_tdata;
  logic [ 15:0] slot_tuser;

  logic         data_tvalid;
  logic         data_tready;
  logic [ 63:0] data_tdata;
  logic [  7:0] data_tkeep;
  logic         data_tlast;

  logic         tx_tvalid;
  logic [ 63:0] tx_tdata;
  logic         tx_tlast;

  logic         awvalid;
  logic         awready;
  logic [ 39:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic [  3:0] awid;
  logic [  3:0] awcache;
  logic [  2:0] awprot;
  logic         wvalid;
  logic         wready;
  logic [127:0] wdata;
  logic [ 15:0] wstrb;
  logic         wlast;
  logic         bvalid;
  logic         bready;
  logic [  1:0] bresp;
  logic [  3:0] bid;

  logic         psel;
  logic         penable;
  logic         pwrite;
  logic [ 11:0] paddr;
  logic [ 31:0] pwdata;
  logic [  3:0] pstrb;
  logic [  2:0] pprot;
  logic         pready;
  logic [ 31:0] prdata;
  logic         pslverr;

  logic         irq;

  always #1 clk = !clk;

  apz_scppm u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_slot_tvalid(slot_tvalid),
      .o_slot_tready(slot_tready),
      .i_slot_tdata (slot_tdata),
      .i_slot_tuser (slot_tuser),
      .i_data_tvalid(data_tvalid),
      .o_data_tready(data_tready),
      .i_data_tdata (data_tdata),
      .i_data_tkeep (data_tkeep),
      .i_data_tlast (data_tlast),
      .o_tx_tvalid  (tx_tvalid),
      .i_tx_tready  (1'b1),
      .o_tx_tdata   (tx_tdata),
      .o_tx_tlast   (tx_tlast),
      .o_m_awvalid  (awvalid),
      .i_m_awready  (awready),
      .o_m_awaddr   (awaddr),
      .o_m_awlen    (awlen),
      .o_m_awsize   (awsize),
      .o_m_awburst  (awburst),
      .o_m_awid     (awid),
      .o_m_awcache  (awcache),
      .o_m_awprot   (awprot),
      .o_m_wvalid   (wvalid),
      .i_m_wready   (wready),
      .o_m_wdata    (wdata),
      .o_m_wstrb    (wstrb),
      .o_m_wlast    (wlast),
      .i_m_bvalid   (bvalid),
      .o_m_bready   (bready),
      .i_m_bresp    (bresp),
      .i_m_bid      (bid),
      .i_apb_psel   (psel),
      .i_apb_penable(penable),
      .i_apb_pwrite (pwrite),
      .i_apb_paddr  (paddr),
      .i_apb_pwdata (pwdata),
      .i_apb_pstrb  (pstrb),
      .i_apb_pprot  (pprot),
      .o_apb_pready (pready),
      .o_apb_prdata (prdata),
      .o_apb_pslverr(pslverr),
      .o_irq        (irq)
  );

  apz_tb_watchdog #(.LIMIT(600_000)) u_watchdog (.i_clk(clk));

  apz_tb_axi_slave #(
      .SEED(32'd29)
  ) u_slave (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awvalid(awvalid),
      .o_awready(awready),
      .i_awaddr (awaddr),
      .i_awlen  (awlen),
      .i_awsize (awsize),
      .i_awburst(awburst),
      .i_awid   (awid),
      .i_awcache(awcache),
      .i_awprot (awprot),
      .i_wvalid (wvalid),
      .o_wready (wready),
      .i_wdata  (wdata),
      .i_wstrb  (wstrb),
      .i_wlast  (wlast),
      .o_bvalid (bvalid),
      .i_bready (bready),
      .o_bresp  (bresp),
      .o_bid    (bid)
  );

  apz_tb_apb_driver u_apb (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_psel   (psel),
      .o_penable(penable),
      .o_pwrite (pwrite),
      .o_paddr  (paddr),
      .o_pwdata (pwdata),
      .o_pstrb  (pstrb),
      .o_pprot  (pprot),
      .i_pready (pready),
      .i_prdata (prdata),
      .i_pslverr(pslverr)
  );

  typedef struct packed {
    logic [63:0] data;
    logic [7:0]  keep;
    logic        last;
  } data_beat_t;

  int unsigned            seed = 5;
  logic            [31:0] rng;
  data_beat_t             data_q         [     $];
  longint unsigned        cycle = 0;
  longint unsigned        tx_beats = 0;
  longint unsigned        data_beats = 0;
  int                     handle         [FRAMES];
  int                     iters          [FRAMES];
  bit                     crc_ok         [FRAMES];

  // user frame source
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      data_tvalid <= 1'b0;
    end else begin
      if (data_tvalid && data_tready) data_beats++;
      if (!data_tvalid || data_tready) begin
        if (data_q.size() != 0) begin
          data_beat_t beat;
          beat = data_q.pop_front();
          data_tvalid <= 1'b1;
          data_tdata  <= beat.data;
          data_tkeep  <= beat.keep;
          data_tlast  <= beat.last;
        end else begin
          data_tvalid <= 1'b0;
        end
      end
    end
  end

  // the external slot input carries noise once loopback is on, which must then be ignored
  bit noise_on = 1'b0;

  always @(posedge clk) begin
    rng = rng_next(rng);
    slot_tvalid <= noise_on && rng[0];
    slot_tuser  <= rng[31:16];
    rng = rng_next(rng);
    slot_tdata <= {rng, rng_next(rng)};
  end

  always @(posedge clk) if (rst_n && tx_tvalid) tx_beats++;

  // encoder output gaps inside a frame
  bit                    enc_first = 1'b1;
  bit                    enc_inside = 1'b0;
  longint unsigned       enc_idle = 0;
  longint unsigned       enc_held = 0;
  logic            [1:0] sync_prev = 2'd0;

  always @(posedge clk) begin
    if (rst_n) begin
      sync_prev <= u_dut.sync_state;
      if (u_dut.enc_tvalid && u_dut.enc_tready) begin
        enc_first  <= u_dut.enc_tlast;
        enc_inside <= !u_dut.enc_tlast;
        if (u_dut.enc_tlast) begin
          enc_idle <= 0;
          enc_held <= 0;
        end
      end else if (u_dut.enc_tvalid) begin
        enc_held <= enc_held + 1;
      end else if (enc_inside) begin
        enc_idle <= enc_idle + 1;
      end
    end
  end

  // codeword progress through the units, with +trace
  bit trace = 1'b0;
  initial trace = $test$plusargs("trace");

  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (u_dut.desc_take) $display("%0t trace: ingest takes seq %0d", $time, u_dut.desc.seq);
      if (u_dut.rdy_valid && u_dut.rdy_ready) begin
        $display("%0t trace: channel buffer %0d ready, seq %0d", $time, u_dut.rdy_buf,
                 u_dut.rdy_desc.seq);
      end
      if (u_dut.in_start) $display("%0t trace: inner pass, slot %0d", $time, u_dut.in_slot);
      if (u_dut.in_done) $display("%0t trace: inner done", $time);
      if (u_dut.out_start) $display("%0t trace: outer pass, slot %0d", $time, u_dut.out_slot);
      if (u_dut.out_done) $display("%0t trace: outer done", $time);
      if (u_dut.cmp_valid && u_dut.cmp_ready) begin
        $display("%0t trace: result seq %0d, iterations %0d, crc %0b", $time, u_dut.cmp.desc.seq,
                 u_dut.cmp.iters, u_dut.cmp.crc_ok);
      end
      if (u_dut.ev_record) $display("%0t trace: record written", $time);
      if (u_dut.ev_enc_frame) $display("%0t trace: user frame encoded", $time);
      if (u_dut.ev_lock) $display("%0t trace: lock", $time);
      if (u_dut.ev_loss) $display("%0t trace: loss", $time);
      if (u_dut.ev_drop_cw) $display("%0t trace: codeword dropped", $time);
      if (u_dut.fe_cw_first && u_dut.fe_valid) $display("%0t trace: codeword starts", $time);
      if (u_dut.fe_cw_last && u_dut.fe_valid) $display("%0t trace: codeword ends", $time);
      if (u_dut.ps_commit) $display("%0t trace: commit seq %0d", $time, u_dut.ps_desc.seq);
      if (u_dut.sync_state != sync_prev)
        $display("%0t trace: sync state %0d", $time, u_dut.sync_state);
      if (data_tvalid && data_tready && data_tlast) $display("%0t trace: user frame taken", $time);
      if (u_dut.enc_tvalid && u_dut.enc_tready) begin
        if (enc_first) $display("%0t trace: encoder frame starts", $time);
        if (u_dut.enc_tlast) begin
          $display("%0t trace: encoder frame ends, %0d idle and %0d held cycles", $time, enc_idle,
                   enc_held);
        end
      end
    end
  end

  // register access
  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    logic slverr;
    u_apb.read(addr, data, slverr);
    check(!slverr, $sformatf("read of 0x%03h answered PSLVERR", addr));
  endtask

  task automatic reg_check(input logic [11:0] addr, input logic [31:0] expected, input string name);
    logic [31:0] data;
    reg_read(addr, data);
    check(data == expected, $sformatf("%s: read 0x%08h, expected 0x%08h", name, data, expected));
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    logic slverr;
    u_apb.write(addr, data, 4'hF, slverr);
    check(!slverr, $sformatf("write of 0x%03h answered PSLVERR", addr));
  endtask

  task automatic wait_register(input logic [11:0] addr, input logic [31:0] mask,
                               input logic [31:0] value, input longint unsigned timeout,
                               input string name, output longint unsigned waited);
    logic [31:0] data;
    logic slverr;
    longint unsigned start;
    start = cycle;
    do begin
      u_apb.read(addr, data, slverr);
      if ((data & mask) == value) break;
    end while (cycle - start < timeout);
    waited = cycle - start;
    check((data & mask) == value, $sformatf(
          "%s not reached in %0d cycles (read 0x%08h)", name, timeout, data));
  endtask

  // reference codewords
  function automatic void build_frames();
    for (int f = 0; f < FRAMES; f++) begin
      int bytes;
      handle[f] = apz_m_new(M_LOG2, 0, NZ_MAX, LLR_W, SM_W, N_OUTER, WIN_LEN);
      apz_m_data_random(handle[f], seed * 1000 + f);
      apz_m_encode(handle[f]);
      apz_m_channel_clean(handle[f], PULSE);
      apz_m_compress(handle[f]);
      apz_m_dec_init(handle[f], SCALE, ERASE);
      iters[f] = apz_m_decode(handle[f], ITER_LIMIT, EARLY_STOP);
      crc_ok[f] = (apz_m_crc_ok(handle[f], 2 * iters[f]) != 0);
      bytes = apz_m_data_bytes(handle[f]);
      for (int b = 0; b < bytes; b += 8) begin
        data_beat_t beat;
        beat.data = '0;
        beat.keep = '0;
        for (int k = 0; k < 8 && b + k < bytes; k++) begin
          beat.data[8*k+:8] = 8'(apz_m_data_byte(handle[f], b + k));
          beat.keep[k] = 1'b1;
        end
        beat.last = (b + 8 >= bytes);
        data_q.push_back(beat);
      end
    end
  endfunction

  // decoded bytes from the decisions of the last outer pass, first info bit in bit 7
  function automatic logic [7:0] decoded_byte(input int f, input int idx);
    logic [7:0] value;
    for (int i = 0; i < 8; i++)
    value[7-i] = 1'(apz_m_dec_bit(handle[f], 2 * iters[f], 8 * idx + i));
    return value;
  endfunction

  function automatic void check_entry(input int f);
    longint unsigned        entry;
    int                     bytes;
    int                     wrong;
    logic            [ 7:0] record[RECORD_BYTES];
    logic            [31:0] flags;
    bit                     good;
    entry = RING_BASE + longint'(f) * ENTRY_BYTES;
    bytes = apz_m_data_bytes(handle[f]);

    wrong = 0;
    for (int b = 0; b < bytes; b++) begin
      if (!u_slave.written(entry + b) || u_slave.read_byte(entry + b) != decoded_byte(f, b)) begin
        if (wrong < 4) begin
          $display("entry %0d byte %0d: written %0b, got 0x%02h, expected 0x%02h", f, b,
                   u_slave.written(entry + b), u_slave.read_byte(entry + b), decoded_byte(f, b));
        end
        wrong++;
      end
    end
    check_eq(wrong, 0, $sformatf("entry %0d: frame bytes differing from the model's decisions", f));

    wrong = 0;
    for (int b = 0; b < bytes; b++)
    if (decoded_byte(f, b) != 8'(apz_m_data_byte(handle[f], b))) wrong++;
    check_eq(wrong, 0, $sformatf("entry %0d: model decisions differing from the user data", f));

    good = crc_ok[f] && (apz_m_cs_ovf_count(handle[f]) == 0);
    flags = {22'b0, 1'b1, 7'b0, crc_ok[f], good};
    record = '{default: 8'h00};
    {record[1], record[0]} = 16'(f);
    record[2] = JOB_ID;
    record[3] = 8'(EARLY_STOP << 5);
    record[4] = 8'(iters[f]);
    record[5] = 8'(ITER_LIMIT);
    {record[7], record[6]} = 16'(apz_m_cs_ovf_count(handle[f]));
    {record[11], record[10], record[9], record[8]} = flags;
    {record[13], record[12]} = 16'(bytes);
    {record[15], record[14]} = 16'(ERASE);
    record[16] = 8'(SCALE);
    wrong = 0;
    for (int b = 0; b < RECORD_BYTES; b++) begin
      logic [7:0] got;
      got = u_slave.read_byte(entry + RECORD_OFFSET + b);
      if (!u_slave.written(entry + RECORD_OFFSET + b) || got != record[b]) begin
        if (wrong < 4) begin
          $display("entry %0d record byte 0x%02h: got 0x%02h, expected 0x%02h", f, b, got,
                   record[b]);
        end
        wrong++;
      end
    end
    check_eq(wrong, 0, $sformatf("entry %0d: status record bytes differing", f));
  endfunction

  // bursts of one entry: frame bursts of 16, 16, 16 and 11 beats, then the 2-beat record
  function automatic void check_bursts();
    int unsigned expected[longint unsigned];
    int unsigned seen[longint unsigned];
    for (int f = 0; f < FRAMES; f++) begin
      longint unsigned entry;
      entry = RING_BASE + longint'(f) * ENTRY_BYTES;
      expected[entry] = 15;
      expected[entry+256] = 15;
      expected[entry+512] = 15;
      expected[entry+768] = 10;
      expected[entry+RECORD_OFFSET] = 1;
    end
    check_eq(u_slave.bursts.size(), expected.size(), "bursts written");
    foreach (u_slave.bursts[i]) begin
      longint unsigned addr;
      addr = u_slave.bursts[i].addr;
      check(expected.exists(addr) && !seen.exists(addr), $sformatf(
            "burst %0d at 0x%0h not expected or repeated", i, addr));
      if (expected.exists(addr)) begin
        check_eq(u_slave.bursts[i].len, expected[addr], $sformatf("length of burst at 0x%0h", addr
                 ));
      end
      seen[addr] = 1;
    end
    check_eq(u_slave.mem.size(), FRAMES * (data_bytes() + RECORD_BYTES), "bytes written in memory");
  endfunction

  function automatic int data_bytes();
    return apz_m_data_bytes(handle[0]);
  endfunction

  initial begin
    logic            [31:0] data;
    logic                   slverr;
    longint unsigned        waited;
    int                     good_count;

    void'($value$plusargs("seed=%d", seed));
    rng = 32'(seed) ^ 32'h9E37_79B9;
    build_frames();

    // hard reset: no port accepts a transfer
    repeat (8) @(posedge clk);
    check(!slot_tready && !data_tready && !tx_tvalid, "a port accepts or offers in reset");
    @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);

    // identification in the first access after reset, then the build
    reg_check(A_ID, ID_VALUE, "ID");
    check(slot_tready, "slot input not ready after reset");
    reg_check(A_PARAMS, PARAMS_VALUE, "PARAMS");
    reg_check(A_CTRL, 32'h0, "CTRL reset");
    reg_check(A_STATUS, 32'h0, "STATUS reset");
    reg_check(A_SYNC_CFG, SYNC_CFG_RESET, "SYNC_CFG reset");

    // write and read back, reserved bits ignored, byte strobes honoured
    reg_check(A_JOB_LLR, JOB_LLR_RESET, "JOB_LLR reset");
    reg_write(A_JOB_LLR, 32'hF123_FF45);
    reg_check(A_JOB_LLR, 32'h0123_0045, "JOB_LLR read back");
    u_apb.write(A_JOB_COUNT, 32'hAABB_CCDD, 4'b0101, slverr);
    check(!slverr, "strobed write answered PSLVERR");
    reg_check(A_JOB_COUNT, 32'h00BB_00DD, "JOB_COUNT after a strobed write");

    // error responses
    u_apb.read(A_UNMAPPED, data, slverr);
    check(slverr && data == 32'h0, "unmapped read: no PSLVERR or nonzero data");
    u_apb.write(A_ID, 32'h1234_5678, 4'hF, slverr);
    check(slverr, "write to ID: no PSLVERR");
    reg_check(A_ID, ID_VALUE, "ID after a write");

    // loopback job
    reg_write(A_RING_BASE_LO, 32'(RING_BASE));
    reg_write(A_RING_BASE_HI, 32'(RING_BASE >> 32));
    reg_write(A_SYNC_CFG, 32'((LOSS_COUNT << 16) | (LOCK_THR_M16 << 8) | ACQ_THR_M16));
    reg_write(A_JOB_CFG, {JOB_ID, 11'b0, 5'(ITER_LIMIT), 2'b0, 1'(EARLY_STOP), 1'b0, 4'b0});
    reg_write(A_JOB_LLR, 32'((ERASE << 16) | SCALE));
    reg_write(A_JOB_COUNT, FRAMES);
    reg_write(A_IRQ_ENABLE, 32'((1 << IRQ_RECORD) | (1 << IRQ_LOCK)));
    reg_write(A_ENC_CTRL, 32'((PULSE << 12) | 1));
    reg_write(A_CTRL, 32'h3);
    noise_on = 1'b1;
    reg_write(A_JOB_CMD, 32'h1);
    reg_check(A_JOB_STATUS, {16'h0, JOB_ID, 8'h01}, "JOB_STATUS after the push");
    check(!irq, "interrupt before any event");

    // encoder frames through the internal loopback
    wait_register(A_STATUS, 32'h3, SYNC_LOCK, LOCK_TIMEOUT, "STATUS.SYNC LOCK", waited);
    $display("%0t lock after %0d cycles", $time, waited);
    reg_read(A_IRQ_STATUS, data);
    check(data[IRQ_LOCK], "IRQ_STATUS.LOCK not set at lock");
    check(irq, "o_irq low with IRQ_STATUS.LOCK enabled");
    reg_check(A_CNT_LOCK, 32'd1, "CNT_LOCK");

    // records in the ring
    wait_register(A_RING_WR_IDX, 32'hFFFF, FRAMES, RECORD_TIMEOUT, "RING_WR_IDX", waited);
    $display("%0t %0d records after %0d more cycles", $time, FRAMES, waited);
    repeat (20) @(posedge clk);
    good_count = 0;
    for (int f = 0; f < FRAMES; f++) begin
      if (crc_ok[f] && apz_m_cs_ovf_count(handle[f]) == 0) good_count++;
    end

    // counters, job and interrupts after the job
    reg_check(A_CNT_RECORDS, FRAMES, "CNT_RECORDS");
    reg_check(A_CNT_GOOD, good_count, "CNT_GOOD");
    reg_check(A_CNT_FAILED, FRAMES - good_count, "CNT_FAILED");
    reg_check(A_CNT_ENC_FRAMES, FRAMES, "CNT_ENC_FRAMES");
    reg_check(A_CNT_ENC_LEN_ERR, 32'd0, "CNT_ENC_LEN_ERR");
    reg_check(A_CNT_DROP_CW, 32'd0, "CNT_DROP_CW");
    reg_check(A_CNT_DROP_BEAT, 32'd0, "CNT_DROP_BEAT");
    reg_check(A_NEXT_SEQ, FRAMES, "NEXT_SEQ");
    reg_check(A_OLDEST_SEQ, FRAMES, "OLDEST_SEQ");
    reg_check(A_JOB_STATUS, {5'b0, 1'b1, 2'd0, JOB_ID, 16'h0}, "JOB_STATUS after the count");
    reg_check(A_IRQ_STATUS, 32'((1 << IRQ_RECORD) | (1 << IRQ_JOB_END) | (1 << IRQ_LOCK)),
              "IRQ_STATUS after the job");
    reg_write(A_IRQ_STATUS, 32'h1FFF);
    reg_check(A_IRQ_STATUS, 32'h0, "IRQ_STATUS after W1C");
    @(posedge clk);
    check(!irq, "o_irq still high after the status was cleared");
    for (int f = 0; f < FRAMES; f++) check_entry(f);
    check_bursts();
    check_eq(tx_beats, 0, "tx beats offered in loopback");
    check_eq(data_beats, FRAMES * ((data_bytes() + 7) / 8), "user beats taken");

    for (int f = 0; f < FRAMES; f++) apz_m_free(handle[f]);
    finish();
  end

endmodule
