module tb_common_selftest;
  import apz_tb_pkg::*;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;

  // stream pair
  logic         src_tvalid;
  logic         src_tready;
  logic [ 63:0] src_tdata;
  logic [ 15:0] src_tuser;
  logic [ 15:0] src_beat_num;

  // axi write channels
  logic         awvalid;
  logic         awready;
  logic [ 39:0] awaddr;
  logic [  7:0] awlen;
  logic         wvalid;
  logic         wready;
  logic [127:0] wdata;
  logic [ 15:0] wstrb;
  logic         wlast;
  logic         bvalid;
  logic         bready;
  logic [  1:0] bresp;
  logic [  3:0] bid;

  // apb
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

  string        negative = "";

  always #1 clk = !clk;

  apz_tb_watchdog #(
      .LIMIT(200_000)
  ) u_watchdog (
      .i_clk(clk)
  );

  apz_tb_axis_source #(
      .SEED(32'd11)
  ) u_source (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_tvalid(src_tvalid),
      .i_tready(src_tready),
      .o_tdata (src_tdata),
      .o_tuser   (src_tuser),
      .o_beat_num(src_beat_num)
  );

  apz_tb_axis_sink #(
      .DATA_W(96),
      .SEED  (32'd12)
  ) u_sink (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_tvalid(src_tvalid),
      .o_tready(src_tready),
      .i_tdata ({src_beat_num, src_tuser, src_tdata}),
      .i_tlast (1'b0)
  );

  apz_tb_axi_slave #(
      .SEED(32'd13)
  ) u_slave (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awvalid(awvalid),
      .o_awready(awready),
      .i_awaddr (awaddr),
      .i_awlen  (awlen),
      .i_awsize (3'd4),
      .i_awburst(2'd1),
      .i_awid   (4'd0),
      .i_awcache(4'b0011),
      .i_awprot (3'b000),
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

  // scripted axi master
  typedef struct packed {
    logic [39:0] addr;
    logic [7:0]  len;
  } aw_cmd_t;

  typedef struct packed {
    logic [127:0] data;
    logic [15:0]  strb;
    logic         last;
  } w_cmd_t;

  aw_cmd_t         aw_script     [$];
  w_cmd_t          w_script      [$];
  int unsigned     master_gap = 20;
  int unsigned     bready_percent = 70;
  bit              neg_aw_drop = 1'b0;
  bit              neg_w_change = 1'b0;
  logic     [31:0] master_rng = 32'd14;
  logic     [ 1:0] responses     [$];
  longint unsigned w_cycles      [$];
  logic     [ 7:0] expected_mem  [longint unsigned];

  always @(posedge clk) begin
    if (!rst_n) begin
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
      bready  <= 1'b0;
    end else begin
      if (awvalid && awready) void'(aw_script.pop_front());
      master_rng = rng_next(master_rng);
      if (awvalid && !awready) begin
        if (neg_aw_drop) awvalid <= 1'b0;
      end else begin
        awvalid <= (aw_script.size() != 0) && !rng_percent(master_rng, master_gap);
        if (aw_script.size() != 0) begin
          awaddr <= aw_script[0].addr;
          awlen  <= aw_script[0].len;
        end
      end

      if (wvalid && wready) begin
        void'(w_script.pop_front());
        w_cycles.push_back(u_slave.cycle);
      end
      master_rng = rng_next(master_rng);
      if (wvalid && !wready) begin
        if (neg_w_change) wdata <= ~wdata;
      end else begin
        wvalid <= (w_script.size() != 0) && !rng_percent(master_rng, master_gap);
        if (w_script.size() != 0) begin
          wdata <= w_script[0].data;
          wstrb <= w_script[0].strb;
          wlast <= w_script[0].last;
        end
      end

      if (bvalid && bready) responses.push_back(bresp);
      master_rng = rng_next(master_rng);
      bready <= rng_percent(master_rng, bready_percent);
    end
  end

  // apb register slave with wait states
  logic [31:0] apb_regs    [16];
  int unsigned apb_wait;
  int unsigned apb_wait_target;
  logic [31:0] apb_rng = 32'd15;

  assign pready  = psel && penable && (apb_wait == apb_wait_target);
  assign pslverr = pready && (paddr >= 12'h040);
  assign prdata  = (pready && !pwrite && paddr < 12'h040) ? apb_regs[paddr[5:2]] : 32'h0;

  always @(posedge clk) begin
    if (!rst_n) begin
      apb_wait = 0;
      apb_wait_target = 0;
      for (int i = 0; i < 16; i++) apb_regs[i] <= 32'h0;
    end else if (psel && !penable) begin
      apb_rng = rng_next(apb_rng);
      apb_wait = 0;
      apb_wait_target = apb_rng % 3;
    end else if (psel && penable) begin
      if (pready) begin
        if (pwrite && paddr < 12'h040)
          for (int b = 0; b < 4; b++)
            if (pstrb[b]) apb_regs[paddr[5:2]][8*b+:8] <= pwdata[8*b+:8];
      end else begin
        apb_wait++;
      end
    end
  end

  // stimulus helpers
  function automatic void add_burst(input longint unsigned addr, input int unsigned len,
                                    input logic [31:0] seed, input bit full_strobes);
    aw_cmd_t aw;
    logic [31:0] r;
    aw.addr = addr;
    aw.len = 8'(len);
    aw_script.push_back(aw);
    r = seed;
    for (int i = 0; i <= len; i++) begin
      w_cmd_t w;
      for (int k = 0; k < 4; k++) begin
        r = rng_next(r);
        w.data[32*k+:32] = r;
      end
      r = rng_next(r);
      w.strb = full_strobes ? 16'hFFFF : r[15:0];
      w.last = (i == len);
      for (int b = 0; b < 16; b++)
        if (w.strb[b]) expected_mem[(addr&~64'hF)+16*i+b] = w.data[8*b+:8];
      w_script.push_back(w);
    end
  endfunction

  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic test_stream();
    logic [31:0] r;
    slot_beat_t  sent[$];
    int unsigned n;
    r = 32'd21;
    u_source.gap_percent = 30;
    u_source.first_beat_num = 16'hFF00;
    u_sink.ready_percent = 60;
    for (int i = 0; i < 3000; i++) begin
      slot_beat_t beat;
      r = rng_next(r);
      beat.data[31:0] = r;
      r = rng_next(r);
      beat.data[63:32] = r;
      r = rng_next(r);
      beat.user = r[15:0] & r[31:16];
      sent.push_back(beat);
      u_source.push(beat.data, beat.user);
    end
    n = 0;
    while (u_sink.available() < 3000 && n < 20000) begin
      @(posedge clk);
      n++;
    end
    check_eq(u_sink.available(), 3000, "stream beats delivered");
    check(u_sink.cycles_waiting != 0, "stream saw back-pressure");
    // beat numbers run on from the first one over the taken beats, through the wrap at 2^16
    for (int i = 0; i < 3000 && u_sink.available() != 0; i++) begin
      logic [96:0] got;
      got = u_sink.pop();
      if (got[95:0] != {16'(16'hFF00 + i), sent[i].user, sent[i].data})
        fail($sformatf("stream beat %0d: got %h, sent %h", i, got[95:0], {
             16'(16'hFF00 + i), sent[i].user, sent[i].data}));
      else pass();
    end
    check_eq(u_source.pending(), 0, "source queue drained");
  endtask

  task automatic test_axi();
    logic [31:0] r;
    longint unsigned addr;
    int unsigned len;
    int unsigned n;
    longint unsigned stall_start;
    r = 32'd31;
    u_slave.aw_ready_percent = 60;
    u_slave.w_ready_percent = 70;
    u_slave.b_valid_percent = 50;
    u_slave.resp_delay = 4;
    u_slave.resp_jitter = 8;
    u_slave.inject_error(3);
    u_slave.inject_error(17);
    u_slave.drop_response(30);
    for (int i = 0; i < 40; i++) begin
      r = rng_next(r);
      len = r % 16;
      r = rng_next(r);
      addr = 40'h10_0000_0000 + ((r % 4096) * 16);
      if ((addr & 64'hFFF) + 16 * (len + 1) > 4096) addr = addr & ~64'hFFF;
      add_burst(addr, len, r, (i % 3) != 0);
    end
    // a burst whose data runs ahead of its address
    u_slave.aw_stall = 1'b1;
    wait_cycles(60);
    u_slave.aw_stall = 1'b0;
    // write channel stall in mid-traffic
    wait_cycles(40);
    stall_start = u_slave.cycle;
    u_slave.stall_w(50);
    wait_cycles(60);
    n = 0;
    foreach (w_cycles[i]) if (w_cycles[i] > stall_start + 1 && w_cycles[i] <= stall_start + 50) n++;
    check_eq(n, 0, "write beats accepted during the stall");
    n = 0;
    while ((aw_script.size() != 0 || w_script.size() != 0) && n < 20000) begin
      @(posedge clk);
      n++;
    end
    wait_cycles(200);
    check_eq(responses.size(), 30, "responses held behind the withheld one");
    u_slave.release_dropped();
    n = 0;
    while (responses.size() < 40 && n < 2000) begin
      @(posedge clk);
      n++;
    end
    check_eq(responses.size(), 40, "write responses");
    foreach (responses[i])
      check_eq(responses[i], (i == 3 || i == 17) ? 2 : 0, $sformatf("response %0d", i));
    foreach (u_slave.bursts[i]) begin
      check(u_slave.bursts[i].b_cycle > u_slave.bursts[i].last_w_cycle &&
            u_slave.bursts[i].b_cycle >= u_slave.bursts[i].last_w_cycle + 4,
            $sformatf("burst %0d response delay", i));
    end
    check_eq(u_slave.mem.size(), expected_mem.size(), "bytes written");
    n = 0;
    foreach (expected_mem[a]) if (!u_slave.written(a) || u_slave.read_byte(a) != expected_mem[a]) n++;
    check_eq(n, 0, "memory bytes differing");
  endtask

  task automatic test_apb();
    logic [31:0] model[16];
    logic [31:0] data;
    logic        slverr;
    logic [31:0] r;
    r = 32'd41;
    for (int i = 0; i < 16; i++) begin
      r = rng_next(r);
      model[i] = r;
      u_apb.write(12'(4 * i), r, 4'hF, slverr);
      check_eq(slverr, 0, "apb write slverr");
    end
    u_apb.write(12'h00C, 32'hA5A5_A5A5, 4'b0101, slverr);
    model[3][7:0]   = 8'hA5;
    model[3][23:16] = 8'hA5;
    for (int i = 0; i < 16; i++) begin
      u_apb.read(12'(4 * i), data, slverr);
      check_eq(data, model[i], $sformatf("apb read of register %0d", i));
      check_eq(slverr, 0, "apb read slverr");
    end
    u_apb.write(12'h080, 32'h1, 4'hF, slverr);
    check_eq(slverr, 1, "apb write error captured");
    u_apb.read(12'h044, data, slverr);
    check_eq(slverr, 1, "apb read error captured");
    check_eq(u_apb.slverr_count, 2, "apb error count");
  endtask

  // illegal transfers, each expected to fail the run
  task automatic run_negative();
    $display("negative run %s, the protocol checker must fail it", negative);
    u_slave.aw_ready_percent = 100;
    u_slave.w_ready_percent = 100;
    master_gap = 0;
    case (negative)
      "wlast_early": begin
        add_burst(40'h1000, 3, 32'd5, 1'b1);
        w_script[2].last = 1'b1;
        w_script[3].last = 1'b0;
        w_script.push_back(w_script[3]);
        w_script[4].last = 1'b1;
      end
      "wlast_missing": begin
        add_burst(40'h1000, 1, 32'd5, 1'b1);
        w_script[1].last = 1'b0;
        w_script.push_back(w_script[1]);
        w_script[2].last = 1'b1;
      end
      "wlast_ahead": begin
        u_slave.aw_stall = 1'b1;
        add_burst(40'h1000, 2, 32'd5, 1'b1);
        aw_script[0].len = 8'd1;
        wait_cycles(20);
        u_slave.aw_stall = 1'b0;
      end
      "aw_drop": begin
        u_slave.aw_stall = 1'b1;
        neg_aw_drop = 1'b1;
        add_burst(40'h1000, 0, 32'd5, 1'b1);
        wait_cycles(10);
        u_slave.aw_stall = 1'b0;
      end
      "w_change": begin
        u_slave.w_stall = 1'b1;
        neg_w_change = 1'b1;
        add_burst(40'h1000, 0, 32'd5, 1'b1);
        wait_cycles(10);
        u_slave.w_stall = 1'b0;
      end
      "cross_4k": add_burst(40'h1F80, 15, 32'd5, 1'b1);
      "early_response": begin
        u_slave.early_response = 1'b1;
        u_slave.w_stall = 1'b1;
        add_burst(40'h1000, 3, 32'd5, 1'b1);
        wait_cycles(20);
        u_slave.w_stall = 1'b0;
      end
      default: fail($sformatf("unknown negative run %s", negative));
    endcase
    wait_cycles(100);
  endtask

  initial begin
    void'($value$plusargs("negative=%s", negative));
    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(2);
    if (negative != "") begin
      run_negative();
    end else begin
      fork
        test_stream();
        test_axi();
        test_apb();
      join
    end
    finish();
  end

endmodule
