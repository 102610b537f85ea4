module tb_prim;
  timeunit 1ns;
  timeprecision 1ps;

  import apz_model_pkg::*;

  localparam int unsigned MS_W = 12;
  localparam int unsigned SYM_DATA_W = apz_pkg::SYM_W;
  localparam int unsigned SYM_CODE_W = SYM_DATA_W + apz_pkg::secded_check_w(SYM_DATA_W);
  localparam int unsigned LLR_DATA_W = 6;
  localparam int unsigned LLR_CODE_W = LLR_DATA_W + apz_pkg::secded_check_w(LLR_DATA_W);

  int passed;
  int failed;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 20) $display("FAIL %s", what);
    end
  endtask

  // maxstar against the model's table
  logic signed [MS_W-1:0] ms_a;
  logic signed [MS_W-1:0] ms_b;
  logic signed [MS_W-1:0] ms_y;

  apz_maxstar #(
    .W(MS_W)
  ) u_maxstar (
    .i_a(ms_a),
    .i_b(ms_b),
    .o_y(ms_y)
  );

  // secded at a symbol width and an llr width
  logic [SYM_DATA_W-1:0] sym_data;
  logic [SYM_CODE_W-1:0] sym_code;
  logic [SYM_CODE_W-1:0] sym_bad;
  logic [SYM_DATA_W-1:0] sym_out;
  logic                  sym_sec;
  logic                  sym_ded;

  apz_secded_enc #(
    .DATA_W(SYM_DATA_W)
  ) u_sym_enc (
    .i_data(sym_data),
    .o_code(sym_code)
  );

  apz_secded_dec #(
    .DATA_W(SYM_DATA_W)
  ) u_sym_dec (
    .i_code(sym_bad),
    .o_data(sym_out),
    .o_sec (sym_sec),
    .o_ded (sym_ded)
  );

  logic [LLR_DATA_W-1:0] llr_data;
  logic [LLR_CODE_W-1:0] llr_code;
  logic [LLR_CODE_W-1:0] llr_bad;
  logic [LLR_DATA_W-1:0] llr_out;
  logic                  llr_sec;
  logic                  llr_ded;

  apz_secded_enc #(
    .DATA_W(LLR_DATA_W)
  ) u_llr_enc (
    .i_data(llr_data),
    .o_code(llr_code)
  );

  apz_secded_dec #(
    .DATA_W(LLR_DATA_W)
  ) u_llr_dec (
    .i_code(llr_bad),
    .o_data(llr_out),
    .o_sec (llr_sec),
    .o_ded (llr_ded)
  );

  // crc over bytes
  logic [31:0] crc_in;
  logic [7:0]  crc_byte;
  logic [31:0] crc_out;

  apz_crc32_step #(
    .BITS(8)
  ) u_crc (
    .i_crc (crc_in),
    .i_data(crc_byte),
    .o_crc (crc_out)
  );

  // crc over 64 bits at once must equal eight byte steps
  logic [63:0] crc_word;
  logic [31:0] crc_wide_out;

  apz_crc32_step #(
    .BITS(64)
  ) u_crc_wide (
    .i_crc (crc_in),
    .i_data(crc_word),
    .o_crc (crc_wide_out)
  );

  // fifo with random push and pop against a queue
  logic       clk;
  logic       rst_n;
  logic       fifo_in_valid;
  logic       fifo_in_ready;
  logic [7:0] fifo_in_data;
  logic       fifo_out_valid;
  logic       fifo_out_ready;
  logic [7:0] fifo_out_data;
  logic [2:0] fifo_count;

  apz_fifo #(
    .WIDTH(8),
    .DEPTH(5)
  ) u_fifo (
    .i_clk  (clk),
    .i_rst_n(rst_n),
    .i_valid(fifo_in_valid),
    .o_ready(fifo_in_ready),
    .i_data (fifo_in_data),
    .o_valid(fifo_out_valid),
    .i_ready(fifo_out_ready),
    .o_data (fifo_out_data),
    .o_count(fifo_count)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  initial begin
    int cycles;
    cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (cycles > 200000) begin
        $display("FAIL watchdog");
        $display("%0d passed, %0d failed", passed, failed + 1);
        $fatal(1);
      end
    end
  end

  task automatic test_maxstar();
    for (int a = -600; a <= 600; a += 7) begin
      for (int b = -600; b <= 600; b += 3) begin
        ms_a = MS_W'(a);
        ms_b = MS_W'(b);
        #1;
        check(int'(ms_y) == apz_m_maxstar(a, b), $sformatf("maxstar(%0d,%0d) = %0d, model %0d", a, b,
                                                           ms_y, apz_m_maxstar(a, b)));
      end
    end
    // the table entries and the zero tail around d = 21
    for (int d = 0; d <= 40; d++) begin
      ms_a = MS_W'(d);
      ms_b = '0;
      #1;
      check(int'(ms_y) == apz_m_maxstar(d, 0), $sformatf("maxstar distance %0d", d));
    end
  endtask

  task automatic test_secded();
    for (int trial = 0; trial < 400; trial++) begin
      int flip_a;
      int flip_b;
      for (int idx = 0; idx < int'(SYM_DATA_W); idx++) sym_data[idx] = 1'($urandom());
      #1;
      sym_bad = sym_code;
      #1;
      check(sym_out == sym_data && !sym_sec && !sym_ded, "symbol clean");
      flip_a = $urandom_range(SYM_CODE_W - 1);
      sym_bad = sym_code ^ (SYM_CODE_W'(1) << flip_a);
      #1;
      check(sym_out == sym_data && sym_sec && !sym_ded, $sformatf("symbol single flip %0d", flip_a));
      do flip_b = $urandom_range(SYM_CODE_W - 1); while (flip_b == flip_a);
      sym_bad = sym_bad ^ (SYM_CODE_W'(1) << flip_b);
      #1;
      check(!sym_sec && sym_ded, $sformatf("symbol double flip %0d %0d", flip_a, flip_b));
    end
    // every data value, every single and double flip at the llr width
    for (int value = 0; value < (1 << LLR_DATA_W); value++) begin
      llr_data = LLR_DATA_W'(value);
      #1;
      for (int flip_a = -1; flip_a < int'(LLR_CODE_W); flip_a++) begin
        for (int flip_b = flip_a; flip_b < int'(LLR_CODE_W); flip_b++) begin
          if (flip_a < 0 && flip_b >= 0) continue;
          llr_bad = llr_code;
          if (flip_a >= 0) llr_bad[flip_a] = ~llr_bad[flip_a];
          if (flip_b > flip_a) llr_bad[flip_b] = ~llr_bad[flip_b];
          #1;
          if (flip_a < 0) check(llr_out == llr_data && !llr_sec && !llr_ded, "llr clean");
          else if (flip_b == flip_a)
            check(llr_out == llr_data && llr_sec && !llr_ded, $sformatf("llr single %0d", flip_a));
          else check(!llr_sec && llr_ded, $sformatf("llr double %0d %0d", flip_a, flip_b));
        end
      end
    end
  endtask

  task automatic test_crc();
    // the check value of this crc (poly 04c11db7, preset ones, no reflection, no final xor)
    string message;
    logic [31:0] crc;
    message = "123456789";
    crc = 32'hFFFF_FFFF;
    for (int idx = 0; idx < message.len(); idx++) begin
      crc_in = crc;
      crc_byte = message[idx];
      #1;
      crc = crc_out;
    end
    check(crc == 32'h0376_E6E7, $sformatf("crc check value %08x", crc));
    for (int trial = 0; trial < 200; trial++) begin
      logic [31:0] serial;
      crc_in = $urandom();
      crc_word = {$urandom(), $urandom()};
      serial = crc_in;
      for (int byte_idx = 7; byte_idx >= 0; byte_idx--) begin
        logic [31:0] keep_in;
        keep_in = crc_in;
        crc_in = serial;
        crc_byte = crc_word[byte_idx*8+:8];
        #1;
        serial = crc_out;
        crc_in = keep_in;
      end
      #1;
      check(crc_wide_out == serial, "crc 64-bit step equals byte steps");
    end
  endtask

  task automatic test_fifo();
    logic [7:0] expected[$];
    rst_n = 1'b0;
    fifo_in_valid = 1'b0;
    fifo_out_ready = 1'b0;
    repeat (3) @(posedge clk);
    #0.1 rst_n = 1'b1;
    for (int cycle = 0; cycle < 5000; cycle++) begin
      fifo_in_valid = ($urandom_range(99) < 60);
      fifo_in_data = 8'($urandom());
      fifo_out_ready = ($urandom_range(99) < 50);
      #0.5;
      check(int'(fifo_count) == expected.size(), "fifo count");
      check(fifo_in_ready == (expected.size() < 5), "fifo ready");
      check(fifo_out_valid == (expected.size() > 0), "fifo valid");
      if (fifo_out_valid) check(fifo_out_data == expected[0], "fifo order");
      @(posedge clk);
      if (fifo_out_valid && fifo_out_ready) void'(expected.pop_front());
      if (fifo_in_valid && fifo_in_ready) expected.push_back(fifo_in_data);
      #0.1;
    end
  endtask

  initial begin
    passed = 0;
    failed = 0;
    test_maxstar();
    test_secded();
    test_crc();
    test_fifo();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
