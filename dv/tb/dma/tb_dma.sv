module tb_dma;
  import apz_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  localparam logic [39:0] RING_BASE = 40'hA5_1234_5800;
  localparam int unsigned ENTRY_BYTES = 2048;
  localparam int unsigned STATUS_OFFSET = 'h7E0;
  localparam int unsigned STATUS_BYTES = 32;
  localparam int unsigned WORD_BYTES = 16;
  localparam int unsigned N_BUF = 3;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  // dut ports
  logic                        rst_n;
  logic                        dp_rst_n;
  logic                        cfg_enable;
  logic       [          15:0] cfg_entries;
  logic       [          15:0] rd_idx;
  logic       [          31:0] cfg_timeout;
  logic       [          15:0] wr_idx;
  logic                        cmp_valid;
  logic                        cmp_ready;
  cw_result_t                  cmp;
  logic                        dec_rd_valid;
  decbuf_t                     dec_rd_buf;
  logic       [DEC_ADDR_W-1:0] dec_rd_word;
  logic       [DEC_WORD_W-1:0] dec_rd_data;
  logic                        dec_free_valid;
  decbuf_t                     dec_free_buf;
  logic                        soft_req;
  logic                        drained;
  logic                        lost_valid;
  seq_t                        lost_upto;
  seq_t                        oldest;
  logic                        awvalid;
  logic                        awready;
  logic       [          39:0] awaddr;
  logic       [           7:0] awlen;
  logic       [           2:0] awsize;
  logic       [           1:0] awburst;
  logic       [           3:0] awid;
  logic       [           3:0] awcache;
  logic       [           2:0] awprot;
  logic                        wvalid;
  logic                        wready;
  logic       [         127:0] wdata;
  logic       [          15:0] wstrb;
  logic                        wlast;
  logic                        bvalid;
  logic                        bready;
  logic       [           1:0] bresp;
  logic       [           3:0] bid;
  logic                        halted;
  logic                        ev_record;
  logic                        ev_axi_err;
  logic                        ev_timeout;

  apz_dma u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_dp_rst_n         (dp_rst_n),
      .i_cfg_enable       (cfg_enable),
      .i_cfg_ring_base    (RING_BASE),
      .i_cfg_ring_entries (cfg_entries),
      .i_cfg_ring_rd_idx  (rd_idx),
      .i_cfg_bresp_timeout(cfg_timeout),
      .o_ring_wr_idx      (wr_idx),
      .i_cmp_valid        (cmp_valid),
      .o_cmp_ready        (cmp_ready),
      .i_cmp              (cmp),
      .o_dec_rd_valid     (dec_rd_valid),
      .o_dec_rd_buf       (dec_rd_buf),
      .o_dec_rd_word      (dec_rd_word),
      .i_dec_rd_data      (dec_rd_data),
      .o_dec_free_valid   (dec_free_valid),
      .o_dec_free_buf     (dec_free_buf),
      .i_soft_req         (soft_req),
      .o_drained          (drained),
      .i_lost_valid       (lost_valid),
      .i_lost_upto        (lost_upto),
      .o_oldest_unreported(oldest),
      .o_m_awvalid        (awvalid),
      .i_m_awready        (awready),
      .o_m_awaddr         (awaddr),
      .o_m_awlen          (awlen),
      .o_m_awsize         (awsize),
      .o_m_awburst        (awburst),
      .o_m_awid           (awid),
      .o_m_awcache        (awcache),
      .o_m_awprot         (awprot),
      .o_m_wvalid         (wvalid),
      .i_m_wready         (wready),
      .o_m_wdata          (wdata),
      .o_m_wstrb          (wstrb),
      .o_m_wlast          (wlast),
      .i_m_bvalid         (bvalid),
      .o_m_bready         (bready),
      .i_m_bresp          (bresp),
      .i_m_bid            (bid),
      .o_busy             (),
      .o_halted           (halted),
      .o_ev_record        (ev_record),
      .o_ev_axi_err       (ev_axi_err),
      .o_ev_timeout       (ev_timeout)
  );

  // slave knobs
  int aw_pct = 100;
  int w_pct = 100;
  bit aw_stall = 1'b0;
  bit w_stall = 1'b0;
  int b_min = 0;
  int b_max = 0;
  int err_at = -1;
  int drop_at = -1;
  int axi_errors;
  int drain_beats;

  tb_dma_slave u_slave (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_aw_pct  (aw_pct),
      .i_w_pct   (w_pct),
      .i_aw_stall(aw_stall),
      .i_w_stall (w_stall),
      .i_b_min   (b_min),
      .i_b_max   (b_max),
      .i_err_at  (err_at),
      .i_drop_at (drop_at),
      .i_awvalid (awvalid),
      .o_awready (awready),
      .i_awaddr  (awaddr),
      .i_awlen   (awlen),
      .i_wvalid  (wvalid),
      .o_wready  (wready),
      .i_wdata   (wdata),
      .i_wstrb   (wstrb),
      .i_wlast   (wlast),
      .o_bvalid  (bvalid),
      .i_bready  (bready),
      .o_bresp   (bresp),
      .o_bid     (bid)
  );

  tb_dma_axi_check u_check (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_soft_req   (soft_req),
      .i_awvalid    (awvalid),
      .i_awready    (awready),
      .i_awaddr     (awaddr),
      .i_awlen      (awlen),
      .i_awsize     (awsize),
      .i_awburst    (awburst),
      .i_awid       (awid),
      .i_awcache    (awcache),
      .i_awprot     (awprot),
      .i_wvalid     (wvalid),
      .i_wready     (wready),
      .i_wdata      (wdata),
      .i_wstrb      (wstrb),
      .i_wlast      (wlast),
      .i_bvalid     (bvalid),
      .i_bready     (bready),
      .o_errors     (axi_errors),
      .o_drain_beats(drain_beats)
  );

  // results
  int passed = 0;
  int failed = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) $display("FAIL at %0t: %s", $time, what);
    end
  endfunction

  // expected records, keyed by the absolute sequence number
  cw_result_t         exp_result    [int];
  logic       [127:0] exp_word      [int];
  bit                 exp_lost      [int];
  int                 next_seq;
  int                 gen_count;

  // codeword source and decision buffers
  int                 gen_total = 0;
  int                 gen_pct = 0;
  int                 cmp_pct = 100;
  int                 data_pct = 90;
  int                 ready_q       [    $];
  int                 buf_owner     [N_BUF];
  bit                 buf_dma       [N_BUF];
  logic       [127:0] dec_mem       [N_BUF] [DEC_WORDS];
  logic               dp_on_q;

  function automatic int frame_bytes(input cw_result_t result);
    if (!result.has_data) return 0;
    return (result.desc.rate == RATE_2_3) ? 1255 : 940;
  endfunction

  function automatic int frame_words(input cw_result_t result);
    return (frame_bytes(result) + 15) / 16;
  endfunction

  function automatic int add_codeword(input int has_data_pct);
    cw_result_t result;
    int seq;
    seq = next_seq;
    next_seq++;
    result = '0;
    result.desc.seq = seq_t'(seq);
    result.desc.job = job_t'($urandom);
    result.desc.mode = mode_e'($urandom_range(3));
    result.desc.rate = rate_e'($urandom_range(1));
    result.desc.iter_limit = iter_t'(1 + $urandom_range(15));
    result.desc.early_stop = 1'($urandom);
    for (int ap = 0; ap < N_APERTURE_MAX; ap++) begin
      result.desc.scale[ap] = scale_t'($urandom);
      result.desc.erase[ap] = erase_t'($urandom);
    end
    result.desc.absent = ap_mask_t'($urandom);
    result.iters = iter_t'($urandom_range(16));
    result.crc_ok = 1'($urandom);
    result.ovf_count = ($urandom_range(3) == 0) ? OVF_CNT_W'($urandom_range(3780)) : '0;
    result.ecc_sec = 1'($urandom);
    result.ecc_ded = ($urandom_range(7) == 0);
    result.watchdog = ($urandom_range(7) == 0);
    result.aborted = ($urandom_range(7) == 0);
    result.sync_lost = ($urandom_range(15) == 0);
    result.good = result.crc_ok && !result.ecc_ded && (result.ovf_count == 0);
    result.has_data = !result.sync_lost && (int'($urandom_range(99)) < has_data_pct);
    result.decbuf = '0;
    exp_result[seq] = result;
    exp_lost[seq] = 1'b0;
    ready_q.push_back(seq);
    return seq;
  endfunction

  // the head codeword takes a decision buffer filled with fresh random bytes
  function automatic bit head_ready();
    cw_result_t result;
    int seq;
    if (ready_q.size() == 0) return 1'b0;
    seq = ready_q[0];
    result = exp_result[seq];
    if (!result.has_data) return 1'b1;
    for (int b = 0; b < N_BUF; b++) begin
      if (buf_owner[b] == seq) return 1'b1;
    end
    for (int b = 0; b < N_BUF; b++) begin
      if (buf_owner[b] == -1) begin
        buf_owner[b] = seq;
        buf_dma[b] = 1'b0;
        result.decbuf = decbuf_t'(b);
        exp_result[seq] = result;
        for (int w = 0; w < DEC_WORDS; w++) begin
          dec_mem[b][w] = {$urandom, $urandom, $urandom, $urandom};
          exp_word[seq*DEC_WORDS+w] = dec_mem[b][w];
        end
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void free_all_buffers();
    for (int b = 0; b < N_BUF; b++) begin
      buf_owner[b] = -1;
      buf_dma[b]   = 1'b0;
    end
  endfunction

  logic [127:0] rd_stage;
  bit           soft_active = 1'b0;

  always @(posedge clk) begin
    dp_on_q <= rst_n && dp_rst_n;
    if (!(rst_n && dp_rst_n) && dp_on_q) begin
      // datapath reset: the iteration controller forgets every codeword it holds
      ready_q.delete();
      free_all_buffers();
      cmp_valid <= 1'b0;
    end else begin
      if (cmp_valid && cmp_ready) begin
        check(rst_n && dp_rst_n, "completion taken in reset");
        if (cmp.has_data) buf_dma[cmp.decbuf] = 1'b1;
        void'(ready_q.pop_front());
        cmp_valid <= 1'b0;
      end else if (!cmp_valid && head_ready() && (!(rst_n && dp_rst_n) || (int'($urandom_range(
              99
          )) < cmp_pct))) begin
        cmp_valid <= 1'b1;
        cmp <= exp_result[ready_q[0]];
      end

      if (rst_n && dp_rst_n && !soft_active && (gen_count < gen_total) && (ready_q.size() < 4) &&
          (int'($urandom_range(
              99
          )) < gen_pct)) begin
        void'(add_codeword(data_pct));
        gen_count++;
      end
    end

    // decision buffer reads, two cycles of latency
    if (rst_n && dec_rd_valid) begin
      check(buf_owner[dec_rd_buf] != -1 && buf_dma[dec_rd_buf],
            "read of a buffer the dma does not own");
      if (buf_owner[dec_rd_buf] != -1)
        check(int'(dec_rd_word) < frame_words(exp_result[buf_owner[dec_rd_buf]]),
              "read past the frame");
    end
    rd_stage <= dec_mem[dec_rd_buf][dec_rd_word];
    dec_rd_data <= rd_stage;

    // buffer returns
    if (rst_n && dec_free_valid) begin
      check(buf_dma[dec_free_buf], "free of a buffer the dma does not own");
      check(buf_owner[dec_free_buf] != -1 && 16'(buf_owner[dec_free_buf] + 1) == oldest,
            "buffer freed before or long after its record");
      buf_owner[dec_free_buf] = -1;
      buf_dma[dec_free_buf]   = 1'b0;
    end

    if (!(rst_n && dp_rst_n)) check(!cmp_ready, "completion ready in reset");
  end

  // software side of the ring
  int sw_seq;
  int sw_pct = 100;
  bit sw_pause = 1'b0;
  int records_seen;
  int lost_seen;
  int frames_seen;

  function automatic logic [39:0] entry_addr(input int idx);
    return RING_BASE + 40'(idx) * 40'(ENTRY_BYTES);
  endfunction

  function automatic void expected_status(input int seq, output byte unsigned record[STATUS_BYTES]);
    cw_result_t  result;
    int unsigned flags;
    int unsigned length;
    for (int k = 0; k < STATUS_BYTES; k++) record[k] = 8'd0;
    record[0] = 8'(seq);
    record[1] = 8'(seq >> 8);
    if (exp_lost[seq]) begin
      record[9] = 8'h01;
      return;
    end
    result = exp_result[seq];
    flags = {
      22'd0,
      result.has_data,
      1'b0,
      result.sync_lost,
      result.aborted,
      result.watchdog,
      result.ecc_ded,
      result.ecc_sec,
      result.ovf_count != 0,
      result.crc_ok,
      result.good
    };
    length = frame_bytes(result);
    record[2] = result.desc.job;
    record[3] = {2'b00, result.desc.early_stop, result.desc.rate, 2'b00, result.desc.mode};
    record[4] = 8'(result.iters);
    record[5] = 8'(result.desc.iter_limit);
    record[6] = 8'(result.ovf_count);
    record[7] = 8'(result.ovf_count >> 8);
    for (int k = 0; k < 4; k++) record[8+k] = 8'(flags >> (8 * k));
    record[12] = 8'(length);
    record[13] = 8'(length >> 8);
    record[14] = 8'(result.desc.erase[0]);
    record[15] = 8'(result.desc.erase[0] >> 8);
    record[16] = result.desc.scale[0];
    record[17] = 8'(result.desc.absent);
  endfunction

  function automatic void consume_entry(input int idx);
    logic         [ 39:0] base;
    byte unsigned         record    [STATUS_BYTES];
    int                   length;
    bit                   status_ok;
    bit                   data_ok;
    bit                   clean;
    logic         [127:0] word;
    base = entry_addr(idx);
    expected_status(sw_seq, record);
    status_ok = 1'b1;
    for (int k = 0; k < STATUS_BYTES; k++) begin
      if (!u_slave.mem.exists(base + 40'(STATUS_OFFSET + k))) status_ok = 1'b0;
      else if (u_slave.mem[base+40'(STATUS_OFFSET+k)] != record[k]) status_ok = 1'b0;
    end
    check(status_ok, $sformatf("status record of sequence %0d in entry %0d", sw_seq, idx));
    if (!status_ok && failed < 10) begin
      for (int k = 0; k < 20; k++) begin
        $display("  byte %0d exp %02x got %02x", k, record[k], u_slave.mem.exists(
                 base + 40'(STATUS_OFFSET + k)) ? u_slave.mem[base+40'(STATUS_OFFSET+k)] : 8'hxx);
      end
    end
    if (exp_lost[sw_seq]) begin
      lost_seen++;
    end else begin
      length  = frame_bytes(exp_result[sw_seq]);
      data_ok = 1'b1;
      clean   = 1'b1;
      for (int k = 0; k < length; k++) begin
        word = exp_word[sw_seq*DEC_WORDS+k/16];
        if (!u_slave.mem.exists(base + 40'(k)) || u_slave.mem[base+40'(k)] != word[8*(k%16)+:8])
          data_ok = 1'b0;
      end
      for (int k = length; k < STATUS_OFFSET; k++) begin
        if (u_slave.mem.exists(base + 40'(k))) clean = 1'b0;
      end
      check(data_ok, $sformatf("frame bytes of sequence %0d", sw_seq));
      check(clean, $sformatf("bytes beyond the frame written for sequence %0d", sw_seq));
      if (length != 0) frames_seen++;
    end
    records_seen++;
    for (int k = 0; k < ENTRY_BYTES; k++) u_slave.mem.delete(base + 40'(k));
    sw_seq++;
  endfunction

  always @(posedge clk) begin
    if (rst_n && !sw_pause && (rd_idx != wr_idx) && (int'($urandom_range(99)) < sw_pct)) begin
      consume_entry(int'(rd_idx));
      rd_idx <= (rd_idx + 1'b1 == cfg_entries) ? '0 : rd_idx + 1'b1;
    end
  end

  // bursts seen by the slave, for the order of status records and frame responses
  typedef struct {
    int entry;
    bit status;
    int epoch;
  } burst_t;

  burst_t burst_q         [$];
  int     data_open       [int];
  int     epoch = 0;
  int     stale_responses;
  int     record_events;
  int     err_events;
  int     timeout_events;
  int     timeout_cycle;
  logic   aw_hold_q;
  logic   dp_q;
  longint cycle = 0;
  int     wlast_cycle     [int];
  int     wlast_count;

  always @(posedge clk) begin
    longint offset;
    int entry;
    int inner;
    burst_t burst;
    cycle <= cycle + 1;
    dp_q  <= dp_rst_n;
    if (!rst_n) begin
      burst_q.delete();
      data_open.delete();
      aw_hold_q   <= 1'b0;
      wlast_count <= 0;
    end else begin
      if (dp_q && !dp_rst_n) begin
        epoch++;
        data_open.delete();
      end
      offset = longint'(awaddr) - longint'(RING_BASE);
      entry  = int'(offset / ENTRY_BYTES);
      inner  = int'(offset % ENTRY_BYTES);
      if (awvalid && !aw_hold_q) begin
        check(offset >= 0 && entry < int'(cfg_entries), "burst outside the ring");
        if (inner == STATUS_OFFSET) begin
          check(awlen == 8'd1, "status record not one 2-beat burst");
          check(!data_open.exists(entry) || data_open[entry] == 0, $sformatf(
                "status of entry %0d issued before its frame responses", entry));
        end else begin
          check(inner + 16 * (int'(awlen) + 1) <= 1264, "frame burst beyond the frame area");
        end
      end
      if (awvalid && awready) begin
        burst.entry  = entry;
        burst.status = (inner == STATUS_OFFSET);
        burst.epoch  = epoch;
        burst_q.push_back(burst);
        if (!burst.status) begin
          if (!data_open.exists(entry)) data_open[entry] = 0;
          data_open[entry]++;
        end
      end
      if (wvalid && wready && wlast) begin
        wlast_cycle[wlast_count] = int'(cycle);
        wlast_count <= wlast_count + 1;
      end
      if (bvalid && bready) begin
        burst = burst_q.pop_front();
        if (burst.epoch != epoch) stale_responses++;
        else if (!burst.status) data_open[burst.entry]--;
      end
      aw_hold_q <= awvalid && !awready;
    end
    if (rst_n && ev_record) record_events++;
    if (rst_n && ev_axi_err) err_events++;
    if (rst_n && ev_timeout) begin
      timeout_events++;
      timeout_cycle = int'(cycle);
    end
  end

  // sequencing
  int watchdog_limit = 200000;

  always @(posedge clk) begin
    if (cycle > longint'(watchdog_limit)) begin
      check(1'b0, "cycle watchdog expired");
      finish_test();
    end
  end

  function automatic void finish_test();
    check(axi_errors == 0, $sformatf("%0d axi protocol violations", axi_errors));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "dma test failed");
    $finish;
  endfunction

  task automatic hard_reset(input bit offer_first);
    rst_n <= 1'b0;
    dp_rst_n <= 1'b0;
    soft_req <= 1'b0;
    lost_valid <= 1'b0;
    repeat (3) @(posedge clk);
    next_seq = 0;
    gen_count = 0;
    sw_seq = 0;
    rd_idx <= '0;
    exp_result.delete();
    exp_word.delete();
    exp_lost.delete();
    u_slave.mem.delete();
    ready_q.delete();
    free_all_buffers();
    @(posedge clk);
    if (offer_first) void'(add_codeword(100));
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    dp_rst_n <= 1'b1;
    @(posedge clk);
    if (offer_first) begin
      check(cmp_valid && cmp_ready, "completion not taken in the first cycle after the hard reset");
    end
  endtask

  // soft reset as the job manager runs it
  task automatic soft_reset(input bit offer_first);
    int upto;
    int oldest_abs;
    int unreported;
    soft_active = 1'b1;
    @(posedge clk);
    soft_req <= 1'b1;
    repeat (2) @(posedge clk);
    upto = next_seq;
    while (!drained) @(posedge clk);
    dp_rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    if (offer_first) void'(add_codeword(100));
    @(posedge clk);
    check(!cmp_ready, "completion ready during the datapath reset");
    dp_rst_n   <= 1'b1;
    soft_req   <= 1'b0;
    lost_valid <= 1'b1;
    lost_upto  <= seq_t'(upto);
    @(posedge clk);
    lost_valid <= 1'b0;

    // a status response taken in the last reset cycle moves the oldest number two cycles later
    repeat (2) @(posedge clk);
    unreported = int'(seq_t'(upto) - oldest);
    oldest_abs = upto - unreported;
    check(oldest_abs >= sw_seq, "oldest unreported number already read by software");
    for (int s = oldest_abs; s < upto; s++) exp_lost[s] = 1'b1;
    if (offer_first) begin
      check((cmp_valid && !cmp_ready) || (unreported == 0),
            "completion taken before the lost-to-reset records");
    end
    soft_active = 1'b0;
  endtask

  task automatic wait_all_reported(input int limit);
    int waited;
    waited = 0;
    while (!((gen_count >= gen_total) && (ready_q.size() == 0) && !cmp_valid && (sw_seq == next_seq)) &&
           waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(waited < limit, $sformatf("records outstanding: software at %0d of %0d", sw_seq, next_seq
          ));
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic void traffic(input int total, input int pct);
    gen_total = gen_count + total;
    gen_pct   = pct;
  endfunction

  function automatic void slave_random();
    aw_pct = 30 + int'($urandom_range(70));
    w_pct  = 30 + int'($urandom_range(70));
    b_min  = 0;
    b_max  = int'($urandom_range(60));
  endfunction

  `include "tb_dma_edges.svh"

  string test_name;
  int unsigned seed = 1;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    rst_n = 1'b0;
    dp_rst_n = 1'b0;
    soft_req = 1'b0;
    lost_valid = 1'b0;
    lost_upto = '0;
    cmp_valid = 1'b0;
    cfg_enable = 1'b1;
    cfg_entries = 16'd8;
    cfg_timeout = 32'd0;
    rd_idx = '0;
    free_all_buffers();
    $display("test %s seed %0d", test_name, seed);

    case (test_name)
      "basic": run_basic();
      "random": run_random();
      "full": run_full();
      "stall": run_stall();
      "axi_err": run_axi_err();
      "soft": run_soft();
      "soft_late": run_soft_late();
      "timeout": run_timeout();
      "timeout_lowered": run_timeout_lowered();
      "soft_status": run_soft_status();
      "soft_resp": run_soft_resp();
      default: check(1'b0, {"unknown test ", test_name});
    endcase
    finish_test();
  end

  // every frame and record in order, no back-pressure
  task automatic run_basic();
    hard_reset(1'b1);
    traffic(40, 20);
    wait_all_reported(60000);
    check(record_events == next_seq, "one record event per record");
    check(frames_seen > 20, "frames were written");
    check(int'(oldest) == next_seq, "oldest unreported after the last record");
  endtask

  // random back-pressure on every channel and delayed responses
  task automatic run_random();
    cfg_entries = 16'd5;
    for (int round = 0; round < 6; round++) begin
      slave_random();
      sw_pct  = 5 + int'($urandom_range(95));
      cmp_pct = 10 + int'($urandom_range(90));
      if (round == 0) hard_reset(1'b1);
      traffic(30, 50);
      wait_all_reported(100000);
    end
    check(record_events == next_seq, "one record event per record");
  endtask

  // the ring fills, the dma stalls and resumes as soon as an entry is read
  task automatic run_full();
    int stuck_idx;
    int resume_wait;
    cfg_entries = 16'd3;
    hard_reset(1'b1);
    sw_pause = 1'b1;
    traffic(12, 100);
    wait_cycles(3000);
    check(wr_idx == 16'd2, "ring stops one entry short of the read index");
    check(records_seen == 0, "software read nothing while paused");
    stuck_idx = burst_q.size();
    wait_cycles(2000);
    check(wr_idx == 16'd2 && !awvalid && burst_q.size() == 0, "nothing written into a full ring");
    check(!cmp_ready, "no completion taken while the ring is full");
    // read one entry by hand and time the restart
    consume_entry(int'(rd_idx));
    rd_idx <= rd_idx + 1'b1;
    resume_wait = 0;
    while (!awvalid && resume_wait < 20) begin
      @(posedge clk);
      resume_wait++;
    end
    check(resume_wait < 8, $sformatf(
          "restart after the read index moved took %0d cycles", resume_wait));
    sw_pause = 1'b0;
    sw_pct   = 3;
    wait_all_reported(100000);
    check(record_events == next_seq, "one record event per record");
    check(stuck_idx == 0, "no burst in flight while full");

    // lost-to-reset records wait for ring space like any other record
    sw_pause = 1'b1;
    traffic(8, 100);
    wait_cycles(3000);
    stuck_idx = int'(wr_idx);
    soft_reset(1'b0);
    wait_cycles(1000);
    check(int'(wr_idx) == stuck_idx && !awvalid,
          "no lost-to-reset record written into a full ring");
    check(int'(seq_t'(next_seq) - oldest) > 0, "records owed while the ring is full");
    sw_pause = 1'b0;
    sw_pct   = 50;
    wait_all_reported(100000);
    check(lost_seen > 0, "lost-to-reset records written after the ring drained");
    check(record_events == next_seq, "one record event per record after the reset");
  endtask

  // address and data channels stalled while the next completions arrive
  task automatic run_stall();
    int records_before;
    int offered;
    hard_reset(1'b1);
    traffic(30, 30);
    wait_cycles(500);
    aw_stall = 1'b1;
    records_before = record_events;
    offered = 0;
    for (int c = 0; c < 3000; c++) begin
      @(posedge clk);
      if (cmp_valid) offered++;
    end
    check(offered > 0, "a completion arrived while the address channel was stalled");
    check(awvalid, "address held while the channel is stalled");
    check(record_events <= records_before + 1,
          "no record completes through a stalled address channel");
    aw_stall = 1'b0;
    wait_cycles(400);
    w_stall = 1'b1;
    offered = 0;
    for (int c = 0; c < 3000; c++) begin
      @(posedge clk);
      if (cmp_valid) offered++;
    end
    check(offered > 0, "a completion arrived while the data channel was stalled");
    check(wvalid, "data beat held while the channel is stalled");
    w_stall = 1'b0;
    slave_random();
    wait_all_reported(100000);
    check(record_events == next_seq, "one record event per record");
  endtask

  // an error response halts the dma until a soft reset
  task automatic run_axi_err();
    int idx_at_halt;
    int records_at_halt;
    hard_reset(1'b1);
    slave_random();
    err_at = 9;
    traffic(25, 40);
    while (err_events == 0 && cycle < 50000) @(posedge clk);
    check(err_events == 1, "error response raised the event");
    wait_cycles(2);
    check(halted, "dma halted after the error response");
    idx_at_halt = int'(wr_idx);
    records_at_halt = record_events;
    wait_cycles(3000);
    check(halted && int'(wr_idx) == idx_at_halt && record_events == records_at_halt,
          "no record while halted");
    err_at = -1;
    soft_reset(1'b0);
    check(!halted, "soft reset clears the halt");
    wait_all_reported(100000);
    check(lost_seen > 0, "lost-to-reset records written");
    check(record_events == next_seq, "one record event per record");
  endtask

  // soft resets at random points of the traffic
  task automatic run_soft();
    cfg_entries = 16'd6;
    hard_reset(1'b1);
    for (int round = 0; round < 14; round++) begin
      slave_random();
      sw_pct = 20 + int'($urandom_range(80));
      traffic(8 + int'($urandom_range(8)), 60);
      wait_cycles(50 + int'($urandom_range(1500)));
      soft_reset(round % 2 == 1);
    end
    traffic(10, 60);
    wait_all_reported(200000);
    check(lost_seen > 0, "lost-to-reset records written");
    check(drain_beats > 0, "some soft reset drained owed beats");
    check(record_events == next_seq, "one record event per record");
    check(int'(oldest) == next_seq, "oldest unreported after the last record");
  endtask

  // responses owed across the soft reset arrive late and are discarded
  task automatic run_soft_late();
    cfg_entries = 16'd8;
    hard_reset(1'b1);
    b_min = 150;
    b_max = 260;
    for (int round = 0; round < 4; round++) begin
      traffic(6, 80);
      while (burst_q.size() < 3) @(posedge clk);
      soft_reset(1'b0);
      check(burst_q.size() > 0, "responses still owed when the reset ends");
      traffic(6, 80);
      wait_all_reported(100000);
    end
    check(stale_responses > 0, "late responses arrived after the reset");
    check(record_events == next_seq, "one record event per record");
  endtask

  // a response that never arrives: timeout, halt through a soft reset, hard reset recovers
  task automatic run_timeout();
    int limit;
    limit = 400;
    cfg_timeout = 32'(limit);
    hard_reset(1'b1);
    b_min = 0;
    b_max = limit - 40;
    traffic(12, 40);
    wait_all_reported(100000);
    check(timeout_events == 0, "no timeout while responses arrive within the limit");
    drop_at = u_slave.aw_index + 7;
    traffic(10, 40);
    while (timeout_events == 0 && cycle < 150000) @(posedge clk);
    check(timeout_events == 1, "timeout event raised");
    $display("timeout event %0d cycles after the last beat of the burst without response",
             timeout_cycle - wlast_cycle[drop_at]);
    check(
        timeout_cycle - wlast_cycle[drop_at] >= limit &&
          timeout_cycle - wlast_cycle[drop_at] <= limit + 2,
        $sformatf("timeout %0d cycles after the last beat", timeout_cycle - wlast_cycle[drop_at]));
    wait_cycles(2);
    check(halted, "halted after the timeout");
    soft_reset(1'b0);
    wait_cycles(2000);
    check(halted, "soft reset does not clear a timeout halt");
    check(timeout_events == 1, "one timeout event");
    drop_at = -1;
    hard_reset(1'b1);
    check(!halted, "hard reset clears the halt");
    record_events = 0;
    traffic(10, 40);
    wait_all_reported(100000);
    check(record_events == next_seq, "one record event per record after the hard reset");
  endtask

  // a limit lowered behind a slow burst: the next burst keeps its own, shorter limit and times out
  // as soon as it is the oldest, long after its deadline passed
  task automatic run_timeout_lowered();
    int late;
    cfg_timeout = 32'd1000;
    hard_reset(1'b1);
    b_min = 300;
    b_max = 400;
    traffic(2, 100);
    while (wlast_count == 0) @(posedge clk);
    @(negedge clk);
    cfg_timeout = 32'd50;
    drop_at = wlast_count;
    while (timeout_events == 0 && cycle < 150000) @(posedge clk);
    check(timeout_events == 1, "timeout event raised after the limit was lowered");
    late = timeout_cycle - wlast_cycle[drop_at];
    $display("timeout event %0d cycles after the last beat of the burst without response", late);
    check(late > 50 && late <= b_max + 10,
          $sformatf("timeout %0d cycles after the last beat, limit 50, older responses within %0d",
                    late, b_max));
    wait_cycles(2);
    check(halted, "halted after the timeout");
    drop_at = -1;
    hard_reset(1'b1);
    record_events = 0;
    b_min = 0;
    b_max = 40;
    traffic(4, 40);
    wait_all_reported(100000);
    check(record_events == next_seq, "one record event per record after the hard reset");
  endtask

endmodule
