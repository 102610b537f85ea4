module tb_outer;

  import apz_pkg::*;
  import apz_model_pkg::*;

  localparam int ENGINES = int'(N_OUTER);
  localparam int ITERATIONS = 3;
  localparam int MAX_REPORT = 10;
  localparam int KB_MILLI = 150;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  // design under test
  logic                        rst_n;
  logic                        start;
  slot_id_t                    start_slot;
  decbuf_t                     start_dec;
  desc_t                       start_desc;
  logic                        start_first;
  logic                        cancel;
  logic                        busy;
  logic                        done;
  logic                        rd_valid;
  slot_id_t                    rd_slot;
  rate_e                       rd_rate;
  step_t                       rd_step;
  llr_t     [ENGINES-1:0][1:0] rd_llr;
  pos_t     [ENGINES-1:0][1:0] rd_pos;
  logic     [ENGINES-1:0][1:0] rd_use;
  logic                        wr_valid;
  slot_id_t                    wr_slot;
  pos_t     [ENGINES-1:0][1:0] wr_pos;
  logic     [ENGINES-1:0][1:0] wr_mask;
  llr_t     [ENGINES-1:0][1:0] wr_llr;
  logic                        dec_valid;
  decbuf_t                     dec_buf;
  step_t                       dec_step;
  logic     [ENGINES-1:0]      dec_bits;
  logic     [ENGINES-1:0]      dec_use;

  apz_outer_siso u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_start      (start),
      .i_start_slot (start_slot),
      .i_start_dec  (start_dec),
      .i_start_desc (start_desc),
      .i_start_first(start_first),
      .i_cancel     (cancel),
      .o_busy       (busy),
      .o_done       (done),
      .o_ol_rd_valid(rd_valid),
      .o_ol_rd_slot (rd_slot),
      .o_ol_rd_rate (rd_rate),
      .o_ol_rd_step (rd_step),
      .i_ol_rd_llr  (rd_llr),
      .i_ol_rd_pos  (rd_pos),
      .i_ol_rd_use  (rd_use),
      .o_ol_wr_valid(wr_valid),
      .o_ol_wr_slot (wr_slot),
      .o_ol_wr_pos  (wr_pos),
      .o_ol_wr_mask (wr_mask),
      .o_ol_wr_llr  (wr_llr),
      .o_dec_valid  (dec_valid),
      .o_dec_buf    (dec_buf),
      .o_dec_step   (dec_step),
      .o_dec_bits   (dec_bits),
      .o_dec_use    (dec_use)
  );

  // code geometry, from the specification
  int qpp_table[N_CODED];

  function automatic int steps_of(input int rate23);
    return rate23 ? 10080 : 7560;
  endfunction

  function automatic int seg_len_of(input int rate23);
    return (steps_of(rate23) + ENGINES - 1) / ENGINES;
  endfunction

  function automatic int min_int(input int a, input int b);
    return (a < b) ? a : b;
  endfunction

  // coded bit of step t, b = 0 for c0 and 1 for c1, or -1 when punctured
  function automatic int coded_index(input int rate23, input int t, input int b);
    if (!rate23) return 2 * t + b;
    if (t % 2 == 0) return 3 * (t / 2) + b;
    return (b == 0) ? -1 : 3 * (t / 2) + 2;
  endfunction

  // extrinsic memory of two slots
  int memory[N_SLOT][N_CODED];

  typedef struct {
    logic                    valid;
    llr_t [ENGINES-1:0][1:0] llr;
    pos_t [ENGINES-1:0][1:0] pos;
    logic [ENGINES-1:0][1:0] use_bit;
  } read_return_t;

  read_return_t read_pipe[ILV_RD_LAT];

  function automatic read_return_t read_lookup(input logic valid, input int slot, input int rate23,
                                               input int step);
    read_return_t result;
    int t;
    int x;
    result.valid = valid;
    for (int e = 0; e < ENGINES; e++) begin
      for (int b = 0; b < 2; b++) begin
        t = seg_len_of(rate23) * e + step;
        x = (valid && t < steps_of(rate23)) ? coded_index(rate23, t, b) : -1;
        if (x >= 0) begin
          result.pos[e][b] = pos_t'(qpp_table[x]);
          result.llr[e][b] = llr_t'(memory[slot][qpp_table[x]]);
          result.use_bit[e][b] = 1'b1;
        end else begin
          result.pos[e][b] = pos_t'($urandom_range(N_CODED - 1));
          result.llr[e][b] = valid ? '0 : llr_t'($urandom);
          result.use_bit[e][b] = 1'b0;
        end
      end
    end
    return result;
  endfunction

  assign rd_llr = read_pipe[ILV_RD_LAT-1].llr;
  assign rd_pos = read_pipe[ILV_RD_LAT-1].pos;
  assign rd_use = read_pipe[ILV_RD_LAT-1].use_bit;

  // pass under check
  int pass_h;
  int pass_p;
  int pass_seed;
  int pass_rate23;
  int pass_slot;
  int pass_dec;
  logic pass_active = 1'b0;
  logic pass_cancelled;
  int pass_errors;
  int pass_reads;
  int expect_step;
  int expect_write_step;
  int pass_writes;
  int written[N_CODED];
  int decided[10080];
  int reported = 0;
  int saturated;

  task automatic report(input string what, input int position, input int expected, input int got);
    pass_errors++;
    if (reported < MAX_REPORT) begin
      $display("MISMATCH seed %0d pass %0d %s position %0d expected %0d got %0d", pass_seed,
               pass_p, what, position, expected, got);
    end
    reported++;
  endtask

  // memory model, read data ILV_RD_LAT cycles after the request
  always @(posedge clk) begin
    for (int k = ILV_RD_LAT - 1; k > 0; k--) read_pipe[k] <= read_pipe[k-1];
    read_pipe[0] <= read_lookup(rst_n && rd_valid, int'(rd_slot), int'(rd_rate), int'(rd_step));
  end

  // request and write checks
  always @(posedge clk) begin
    if (!rst_n) begin
      pass_cancelled = 1'b0;
    end else begin

      if (rd_valid) begin
        if (!pass_active || pass_cancelled) begin
          report("read outside a pass", int'(rd_step), -1, int'(rd_step));
        end else begin
          if (int'(rd_step) != expect_step)
            report("read step", pass_reads, expect_step, int'(rd_step));
          if (int'(rd_slot) != pass_slot)
            report("read slot", int'(rd_step), pass_slot, int'(rd_slot));
          if (int'(rd_rate) != pass_rate23)
            report("read rate", int'(rd_step), pass_rate23, int'(rd_rate));
          expect_step++;
          pass_reads++;
        end
      end
      if (cancel) pass_cancelled = 1'b1;

      if (wr_valid) begin
        if (!pass_active) begin
          report("write outside a pass", 0, 0, 0);
        end else begin
          if (int'(wr_slot) != pass_slot)
            report("write slot", int'(dec_step), pass_slot, int'(wr_slot));
          for (int e = 0; e < ENGINES; e++) begin
            for (int b = 0; b < 2; b++) begin
              int t;
              int x;
              int y;
              t = seg_len_of(pass_rate23) * e + int'(dec_step);
              x = (t < steps_of(pass_rate23)) ? coded_index(pass_rate23, t, b) : -1;
              if (wr_mask[e][b] != (x >= 0))
                report("write mask", t * 2 + b, int'(x >= 0), int'(wr_mask[e][b]));
              if (wr_mask[e][b] && x >= 0) begin
                y = int'(wr_pos[e][b]);
                if (y != qpp_table[x]) begin
                  report("write position of coded bit", x, qpp_table[x], y);
                end else begin
                  if (int'(wr_llr[e][b]) != apz_m_ext(pass_h, pass_p, y)) begin
                    report("extrinsic", y, apz_m_ext(pass_h, pass_p, y), int'(wr_llr[e][b]));
                  end
                  memory[pass_slot][y] = int'(wr_llr[e][b]);
                  written[y]++;
                  if (wr_llr[e][b] == llr_t'(LLR_MAX) || wr_llr[e][b] == llr_t'(-LLR_MAX)) begin
                    saturated++;
                  end
                end
              end
            end
          end
        end
      end

      if (dec_valid) begin
        if (!pass_active) begin
          report("decision outside a pass", 0, 0, 0);
        end else begin
          if (int'(dec_step) != expect_write_step) begin
            report("write step", pass_writes, expect_write_step, int'(dec_step));
          end
          expect_write_step = (int'(dec_step) % int'(WIN_LEN) != 0) ? int'(dec_step) - 1 :
              min_int(int'(dec_step) + 2 * int'(WIN_LEN) - 1, seg_len_of(pass_rate23) - 1);
          pass_writes++;
          if (int'(dec_buf) != pass_dec)
            report("decision buffer", int'(dec_step), pass_dec, int'(dec_buf));
          for (int e = 0; e < ENGINES; e++) begin
            int t;
            t = seg_len_of(pass_rate23) * e + int'(dec_step);
            if (dec_use[e] != (t < steps_of(pass_rate23))) begin
              report("decision use", t, int'(t < steps_of(pass_rate23)), int'(dec_use[e]));
            end
            if (dec_use[e] && t < steps_of(pass_rate23)) begin
              if (int'(dec_bits[e]) != apz_m_dec_bit(pass_h, pass_p, t)) begin
                report("decision", t, apz_m_dec_bit(pass_h, pass_p, t), int'(dec_bits[e]));
              end
              decided[t]++;
            end
          end
        end
      end
    end
  end

  // cycle watchdog
  longint cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 64'd4_000_000) begin
      $display("FAIL watchdog at cycle %0d", cycle);
      $display("0 passed, 1 failed");
      $fatal(1, "watchdog");
    end
  end

  int passed = 0;
  int failed = 0;
  int longest = 0;

  task automatic idle_inputs();
    start       <= 1'b0;
    start_slot  <= '0;
    start_dec   <= '0;
    start_desc  <= '0;
    start_first <= 1'b0;
    cancel      <= 1'b0;
  endtask

  // one outer pass of the design against pass p of the model, entered at a falling edge
  typedef enum int {
    STOP_NONE,
    STOP_CANCEL_PULSE,
    STOP_CANCEL_LEVEL,
    STOP_RESET
  } stop_e;

  task automatic run_pass(input int h, input int p, input int seed, input int rate23,
                          input int slot, input int first, input stop_e stop, input int stop_at);
    int cycles;
    desc_t desc;
    string stop_name;

    // priors from the inner pass before
    for (int y = 0; y < N_CODED; y++) memory[slot][y] = apz_m_ext(h, p - 1, y);
    for (int y = 0; y < N_CODED; y++) written[y] = 0;
    for (int t = 0; t < 10080; t++) decided[t] = 0;

    pass_h            = h;
    pass_p            = p;
    pass_seed         = seed;
    pass_rate23       = rate23;
    pass_slot         = slot;
    pass_dec          = (p / 2) % 3;
    pass_errors       = 0;
    saturated         = 0;
    pass_reads        = 0;
    expect_step       = 0;
    expect_write_step = int'(WIN_LEN) - 1;
    pass_writes       = 0;
    pass_cancelled    = 1'b0;
    pass_active       = 1'b1;

    // start in the cycle of the previous done when possible
    while (busy) @(negedge clk);
    desc      = '0;
    desc.rate = rate23 ? RATE_2_3 : RATE_1_2;
    desc.seq  = seq_t'(seed);
    start       <= 1'b1;
    start_slot  <= slot_id_t'(slot);
    start_dec   <= decbuf_t'(pass_dec);
    start_desc  <= desc;
    start_first <= first[0];
    @(negedge clk);
    start       <= 1'b0;
    start_desc  <= desc_t'({$urandom, $urandom});
    start_first <= 1'($urandom);
    cycles = 1;

    while (!done) begin
      if (cycles == stop_at) begin
        if (stop == STOP_RESET) begin
          rst_n <= 1'b0;
          repeat (3) @(negedge clk);
          rst_n <= 1'b1;
          cycles += 3;
          break;
        end
        if (stop != STOP_NONE) cancel <= 1'b1;
      end else if (stop == STOP_CANCEL_PULSE) begin
        cancel <= 1'b0;
      end
      @(negedge clk);
      cycles++;
      if (cycles > 4 * seg_len_of(rate23) + 1000) begin
        report("pass watchdog", cycles, 0, 0);
        break;
      end
    end
    cancel <= 1'b0;
    if (busy && stop != STOP_RESET) report("busy with done", cycles, 0, 1);
    pass_active = 1'b0;

    // completeness
    if (stop == STOP_NONE) begin
      for (int y = 0; y < N_CODED; y++) begin
        if (written[y] != 1) report("write count", y, 1, written[y]);
      end
      for (int t = 0; t < steps_of(rate23); t++) begin
        if (decided[t] != 1) report("decision count", t, 1, decided[t]);
      end
      if (pass_reads != seg_len_of(rate23)) report("read count", 0, seg_len_of(rate23), pass_reads);
      if (cycles > longest) longest = cycles;
      if (cycles > seg_len_of(rate23) + int'(WIN_LEN) + 24) begin
        report("pass length", 0, seg_len_of(rate23) + int'(WIN_LEN) + 24, cycles);
      end
    end else if (stop != STOP_RESET) begin
      if (cycles > stop_at + int'(ILV_RD_LAT) + 4) begin
        report("cancel acknowledge", 0, stop_at + int'(ILV_RD_LAT) + 4, cycles);
      end
    end

    case (stop)
      STOP_CANCEL_PULSE: stop_name = " cancel pulse";
      STOP_CANCEL_LEVEL: stop_name = " cancel level";
      STOP_RESET: stop_name = " reset";
      default: stop_name = "";
    endcase
    if (pass_errors == 0) passed++;
    else failed++;
    $display(
        "%s seed %0d rate %s pass %0d slot %0d first %0d%s: %0d cycles, %0d errors, %0d saturated",
        pass_errors == 0 ? "PASS" : "FAIL", seed, rate23 ? "2/3" : "1/2", p, slot, first,
        stop_name, cycles, pass_errors, saturated);
  endtask

  function automatic int new_codeword(input int rate23, input int seed);
    int h;
    int ks_milli;
    ks_milli = rate23 ? 2500 : 1700;
    h = apz_m_new(4, rate23, int'(NZ_MAX), int'(LLR_W), int'(SM_W), ENGINES, int'(WIN_LEN));
    if (h < 0) $fatal(1, "model context refused");
    apz_m_data_random(h, seed);
    apz_m_encode(h);
    apz_m_channel(h, seed, ks_milli, KB_MILLI, 0, 0);
    apz_m_compress(h);
    apz_m_dec_init(h, apz_m_nominal_scale(ks_milli, KB_MILLI), apz_m_nominal_erase(ks_milli));
    return h;
  endfunction

  initial begin
    int h[2];
    int seed[2];
    int p;

    for (int x = 0; x < N_CODED; x++) qpp_table[x] = apz_m_qpp(x);
    for (int k = 0; k < ILV_RD_LAT; k++) read_pipe[k] = read_lookup(1'b0, 0, 0, 0);

    rst_n = 1'b0;
    idle_inputs();
    repeat (5) @(negedge clk);
    rst_n <= 1'b1;
    @(negedge clk);

    // two codewords in the two slots, passes alternating
    for (int rate23 = 0; rate23 < 2; rate23++) begin
      for (int c = 0; c < 2; c++) begin
        seed[c] = 1000 * ENGINES + 100 * rate23 + c + 1;
        h[c] = new_codeword(rate23, seed[c]);
      end
      for (int i = 1; i <= ITERATIONS; i++) begin
        for (int c = 0; c < 2; c++) begin
          p = apz_m_dec_pass(h[c]);
          if (p != 2 * i - 1) $fatal(1, "model ran pass %0d", p);
          p = apz_m_dec_pass(h[c]);
          run_pass(h[c], p, seed[c], rate23, c, int'(i == 1), STOP_NONE, 0);
        end
      end
      for (int c = 0; c < 2; c++) apz_m_free(h[c]);
    end

    // stopped passes, each followed by the codeword's passes from the first
    for (int s = 1; s < 4; s++) begin
      stop_e stop;
      int stop_at;
      stop = stop_e'(s);
      stop_at = (s == 2) ? seg_len_of(0) + 10 : 300 + int'($urandom_range(600));
      seed[0] = 1000 * ENGINES + 10 + s;
      h[0] = new_codeword(0, seed[0]);
      void'(apz_m_dec_pass(h[0]));
      p = apz_m_dec_pass(h[0]);
      run_pass(h[0], p, seed[0], 0, s % 2, 1, stop, stop_at);
      run_pass(h[0], p, seed[0], 0, s % 2, 1, STOP_NONE, 0);
      void'(apz_m_dec_pass(h[0]));
      p = apz_m_dec_pass(h[0]);
      run_pass(h[0], p, seed[0], 0, s % 2, 0, STOP_NONE, 0);
      apz_m_free(h[0]);
    end

    $display("longest pass %0d cycles with %0d engines", longest, ENGINES);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || reported != 0) $fatal(1, "outer siso test failed");
    $finish;
  end

endmodule
