module tb_ileave;
  timeunit 1ns; timeprecision 1ps;

  import apz_pkg::*;
  import apz_model_pkg::*;

  localparam int unsigned OL_LANES = 2 * N_OUTER;
  localparam int unsigned CYCLE_LIMIT = 3_000_000;
  localparam int unsigned LAT = ILV_RD_LAT;
  localparam int unsigned MAX_STEPS = 2560;
  localparam int unsigned N_PHASES = 5;
  localparam int unsigned WINDOW = 32;

  int passed;
  int failed;
  int cyc;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 30) $display("FAIL cycle %0d: %s", cyc, what);
    end
  endtask

  // dut
  logic                         clk;
  logic                         rst_n;
  logic                         in_rd_valid;
  slot_id_t                     in_rd_slot;
  mode_e                        in_rd_mode;
  sym_idx_t [MAX_SEGS-1:0]      in_rd_sym;
  llr_t     [IL_LANES-1:0]      in_rd_llr;
  logic                         in_wr_valid;
  slot_id_t                     in_wr_slot;
  mode_e                        in_wr_mode;
  sym_idx_t [MAX_SEGS-1:0]      in_wr_sym;
  logic     [IL_LANES-1:0]      in_wr_mask;
  llr_t     [IL_LANES-1:0]      in_wr_llr;
  logic                         ol_rd_valid;
  slot_id_t                     ol_rd_slot;
  rate_e                        ol_rd_rate;
  step_t                        ol_rd_step;
  llr_t     [ N_OUTER-1:0][1:0] ol_rd_llr;
  pos_t     [ N_OUTER-1:0][1:0] ol_rd_pos;
  logic     [ N_OUTER-1:0][1:0] ol_rd_use;
  logic                         ol_wr_valid;
  slot_id_t                     ol_wr_slot;
  pos_t     [ N_OUTER-1:0][1:0] ol_wr_pos;
  logic     [ N_OUTER-1:0][1:0] ol_wr_mask;
  llr_t     [ N_OUTER-1:0][1:0] ol_wr_llr;
  logic                         inj_arm;
  logic                         inj_double;
  logic                         ecc_sec;
  logic                         ecc_ded;
  slot_id_t                     ecc_slot;

  apz_ileave u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_in_rd_valid(in_rd_valid),
      .i_in_rd_slot (in_rd_slot),
      .i_in_rd_mode (in_rd_mode),
      .i_in_rd_sym  (in_rd_sym),
      .o_in_rd_llr  (in_rd_llr),
      .i_in_wr_valid(in_wr_valid),
      .i_in_wr_slot (in_wr_slot),
      .i_in_wr_mode (in_wr_mode),
      .i_in_wr_sym  (in_wr_sym),
      .i_in_wr_mask (in_wr_mask),
      .i_in_wr_llr  (in_wr_llr),
      .i_ol_rd_valid(ol_rd_valid),
      .i_ol_rd_slot (ol_rd_slot),
      .i_ol_rd_rate (ol_rd_rate),
      .i_ol_rd_step (ol_rd_step),
      .o_ol_rd_llr  (ol_rd_llr),
      .o_ol_rd_pos  (ol_rd_pos),
      .o_ol_rd_use  (ol_rd_use),
      .i_ol_wr_valid(ol_wr_valid),
      .i_ol_wr_slot (ol_wr_slot),
      .i_ol_wr_pos  (ol_wr_pos),
      .i_ol_wr_mask (ol_wr_mask),
      .i_ol_wr_llr  (ol_wr_llr),
      .i_inj_arm    (inj_arm),
      .i_inj_double (inj_double),
      .o_ecc_sec    (ecc_sec),
      .o_ecc_ded    (ecc_ded),
      .o_ecc_slot   (ecc_slot)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > CYCLE_LIMIT) begin
      $display("FAIL cycle watchdog");
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tb_ileave: cycle limit");
    end
  end

  // reference memory, written when a write is issued
  int       ref_llr            [N_SLOT][N_CODED];
  bit       ref_ok             [N_SLOT][N_CODED];

  // injected entries stay corrupted until written again
  bit       inj_pending;
  bit       inj_pending_double;
  int       inj_placed;
  int       inj_seen;
  bit [1:0] corrupt            [N_SLOT][N_CODED];

  // expected ecc events
  typedef struct {
    int due;
    int slot;
    bit ded;
  } ecc_exp_t;
  ecc_exp_t ecc_q[$];

  // expected read data
  typedef struct {
    int due;
    bit outer;
    int step;
    int lanes;
    int exp_llr[32];
    bit exp_chk[32];
    int exp_pos[32];
    bit exp_use[32];
  } rd_exp_t;
  rd_exp_t in_q[$];
  rd_exp_t ol_q[$];

  function automatic int rand_llr();
    return int'($urandom_range(0, (1 << LLR_W) - 1)) - (1 << (LLR_W - 1));
  endfunction

  function automatic llr_t to_llr(input int v);
    return llr_t'(v);
  endfunction

  // read of one entry: expected value and any ecc event it should raise
  function automatic void expect_entry(input int slot, input int pos, input int due,
                                       output int value, output bit chk);
    value = ref_llr[slot][pos];
    chk   = ref_ok[slot][pos];
    if (corrupt[slot][pos] != 0) begin
      ecc_exp_t e;
      e.due  = due;
      e.slot = slot;
      e.ded  = corrupt[slot][pos] == 2;
      ecc_q.push_back(e);
      if (e.ded) chk = 1'b0;
    end
  endfunction

  // injection lands on the first written entry after the arm, inner side first
  function automatic void note_write(input int slot, input int pos);
    corrupt[slot][pos] = 2'd0;
    if (inj_pending) begin
      corrupt[slot][pos] = inj_pending_double ? 2'd2 : 2'd1;
      inj_pending = 1'b0;
      inj_placed++;
    end
  endfunction

  // both sides read forward and write each window backward once its reads have returned
  function automatic int window_end(input int w, input int steps);
    return ((w + 1) * int'(WINDOW) < steps) ? (w + 1) * int'(WINDOW) : steps;
  endfunction

  function automatic void write_step(inout int w, inout int k, input int steps);
    if (k == w * int'(WINDOW)) begin
      w++;
      k = window_end(w, steps) - 1;
    end else begin
      k--;
    end
  endfunction

  // inner side pass
  bit    in_active;
  bit    in_first;
  bit    in_hold_wr;
  int    in_slot;
  mode_e in_mode;
  int    in_m;
  int    in_segs;
  int    in_seg_syms;
  int    in_k_rd;
  int    in_w;
  int    in_k_wr;
  int    in_rd_cyc   [MAX_STEPS];

  function automatic int mode_m(input mode_e mode);
    return 4 + int'(mode);
  endfunction

  function automatic int mode_segs(input mode_e mode);
    case (mode)
      MODE_M16: return 4;
      MODE_M32: return 2;
      default:  return 1;
    endcase
  endfunction

  function automatic int mode_syms(input mode_e mode);
    case (mode)
      MODE_M16: return 3780;
      MODE_M32: return 3024;
      MODE_M64: return 2520;
      default:  return 2160;
    endcase
  endfunction

  task automatic inner_start(input int slot, input mode_e mode, input bit first);
    in_active   = 1'b1;
    in_first    = first;
    in_slot     = slot;
    in_mode     = mode;
    in_m        = mode_m(mode);
    in_segs     = mode_segs(mode);
    in_seg_syms = mode_syms(mode) / in_segs;
    in_k_rd     = first ? in_seg_syms : 0;
    in_w        = 0;
    in_k_wr     = window_end(0, in_seg_syms) - 1;
    // a first pass runs its forward recursion without reads, one symbol a cycle
    for (int k = 0; k < MAX_STEPS; k++) in_rd_cyc[k] = first ? cyc + k : 1 << 30;
  endtask

  task automatic inner_cycle();
    in_rd_valid = 1'b0;
    in_wr_valid = 1'b0;
    in_rd_mode  = in_mode;
    in_wr_mode  = in_mode;
    in_rd_slot  = slot_id_t'(in_slot);
    in_wr_slot  = slot_id_t'(in_slot);
    for (int t = 0; t < MAX_SEGS; t++) begin
      in_rd_sym[t] = sym_idx_t'($urandom);
      in_wr_sym[t] = sym_idx_t'($urandom);
    end
    in_wr_mask = IL_LANES'($urandom);
    for (int n = 0; n < IL_LANES; n++) in_wr_llr[n] = to_llr(rand_llr());
    if (!in_active) return;

    // reads in symbol order
    if (in_k_rd < in_seg_syms && $urandom_range(0, 9) != 0) begin
      rd_exp_t e;
      e.due   = cyc + LAT;
      e.outer = 1'b0;
      e.step  = in_k_rd;
      e.lanes = IL_LANES;
      for (int t = 0; t < in_segs; t++) in_rd_sym[t] = sym_idx_t'(t * in_seg_syms + in_k_rd);
      for (int n = 0; n < IL_LANES; n++) begin
        e.exp_chk[n] = 1'b1;
        e.exp_llr[n] = 0;
        if (n < in_segs * in_m) begin
          int pos;
          pos = in_m * (int'(in_rd_sym[n/in_m])) + n % in_m;
          expect_entry(in_slot, pos, e.due, e.exp_llr[n], e.exp_chk[n]);
        end
      end
      in_q.push_back(e);
      in_rd_valid = 1'b1;
      in_rd_cyc[in_k_rd] = cyc;
      in_k_rd++;
    end

    // writes in beta order, once the window's reads have returned
    if (in_w * int'(WINDOW) < in_seg_syms) begin
      int wend;
      bit due;
      wend = window_end(in_w, in_seg_syms);
      due  = !in_hold_wr && in_k_rd >= wend && cyc > in_rd_cyc[wend-1] + int'(LAT);
      if (due && $urandom_range(0, 9) != 0) begin
        for (int t = 0; t < in_segs; t++) in_wr_sym[t] = sym_idx_t'(t * in_seg_syms + in_k_wr);
        for (int n = 0; n < IL_LANES; n++) begin
          if (in_first) in_wr_mask[n] = 1'b1;
          else in_wr_mask[n] = $urandom_range(0, 9) != 0;
          if (n < in_segs * in_m && in_wr_mask[n]) begin
            int pos;
            pos = in_m * (int'(in_wr_sym[n/in_m])) + n % in_m;
            ref_llr[in_slot][pos] = int'(in_wr_llr[n]);
            ref_ok[in_slot][pos] = 1'b1;
            note_write(in_slot, pos);
          end
        end
        in_wr_valid = 1'b1;
        write_step(in_w, in_k_wr, in_seg_syms);
      end
    end else begin
      in_active = 1'b0;
    end
  endtask

  // outer side pass
  bit    ol_active;
  int    ol_slot;
  rate_e ol_rate;
  int    ol_l;
  int    ol_t;
  int    ol_j_rd;
  int    ol_w;
  int    ol_j_wr;
  int    ol_rd_cyc[MAX_STEPS];
  int    ol_kept_pos[MAX_STEPS][32];
  bit    ol_kept_use[MAX_STEPS][32];

  // coded bit of engine e, step j, bit b, or -1 when unused
  function automatic int coded_bit(input rate_e rate, input int l, input int t_len, input int e,
                                   input int j, input int b);
    int t;
    t = l * e + j;
    if (t >= t_len) return -1;
    if (rate == RATE_1_2) return 2 * t + b;
    if (t % 2 == 1 && b == 0) return -1;
    if (t % 2 == 0) return 3 * (t / 2) + b;
    return 3 * (t / 2) + 2;
  endfunction

  task automatic outer_start(input int slot, input rate_e rate);
    ol_active = 1'b1;
    ol_slot   = slot;
    ol_rate   = rate;
    ol_t      = (rate == RATE_2_3) ? T_RATE23 : T_RATE12;
    ol_l      = (ol_t + N_OUTER - 1) / N_OUTER;
    ol_j_rd   = 0;
    ol_w      = 0;
    ol_j_wr   = window_end(0, ol_l) - 1;
    for (int k = 0; k < MAX_STEPS; k++) ol_rd_cyc[k] = 1 << 30;
  endtask

  task automatic outer_cycle();
    ol_rd_valid = 1'b0;
    ol_wr_valid = 1'b0;
    ol_rd_rate  = ol_rate;
    ol_rd_slot  = slot_id_t'(ol_slot);
    ol_wr_slot  = slot_id_t'(ol_slot);
    ol_rd_step  = step_t'($urandom);
    for (int n = 0; n < OL_LANES; n++) begin
      ol_wr_pos[n/2][n%2]  = pos_t'($urandom);
      ol_wr_mask[n/2][n%2] = $urandom_range(0, 1) != 0;
      ol_wr_llr[n/2][n%2]  = to_llr(rand_llr());
    end
    if (!ol_active) return;

    // reads in step order
    if (ol_j_rd < ol_l && $urandom_range(0, 9) != 0) begin
      rd_exp_t e;
      e.due   = cyc + LAT;
      e.outer = 1'b1;
      e.step  = ol_j_rd;
      e.lanes = OL_LANES;
      for (int n = 0; n < OL_LANES; n++) begin
        int x;
        x = coded_bit(ol_rate, ol_l, ol_t, n / 2, ol_j_rd, n % 2);
        e.exp_use[n] = x >= 0;
        e.exp_chk[n] = 1'b1;
        e.exp_llr[n] = 0;
        e.exp_pos[n] = -1;
        if (x >= 0) begin
          e.exp_pos[n] = apz_m_qpp(x);
          expect_entry(ol_slot, e.exp_pos[n], e.due, e.exp_llr[n], e.exp_chk[n]);
        end
      end
      ol_q.push_back(e);
      ol_rd_valid = 1'b1;
      ol_rd_step = step_t'(ol_j_rd);
      ol_rd_cyc[ol_j_rd] = cyc;
      ol_j_rd++;
    end

    // writes in beta order, to the positions the reads returned
    if (ol_w * int'(WINDOW) < ol_l) begin
      int wend;
      wend = window_end(ol_w, ol_l);
      if (ol_j_rd >= wend && cyc > ol_rd_cyc[wend-1] + int'(LAT) && $urandom_range(0, 9) != 0) begin
        for (int n = 0; n < OL_LANES; n++) begin
          ol_wr_pos[n/2][n%2]  = pos_t'(ol_kept_pos[ol_j_wr][n]);
          ol_wr_mask[n/2][n%2] = ol_kept_use[ol_j_wr][n] && ($urandom_range(0, 9) != 0);
          if (ol_wr_mask[n/2][n%2]) begin
            ref_llr[ol_slot][ol_kept_pos[ol_j_wr][n]] = int'(ol_wr_llr[n/2][n%2]);
            ref_ok[ol_slot][ol_kept_pos[ol_j_wr][n]]  = 1'b1;
            note_write(ol_slot, ol_kept_pos[ol_j_wr][n]);
          end
        end
        ol_wr_valid = 1'b1;
        write_step(ol_w, ol_j_wr, ol_l);
      end
    end else begin
      ol_active = 1'b0;
    end
  endtask

  // returned data against the expectations
  task automatic check_returns();
    while (in_q.size() > 0 && in_q[0].due <= cyc) begin
      rd_exp_t e;
      bit      ok;
      e  = in_q.pop_front();
      ok = e.due == cyc;
      for (int n = 0; n < IL_LANES; n++) begin
        if (e.exp_chk[n] && int'(in_rd_llr[n]) != e.exp_llr[n]) begin
          ok = 1'b0;
          if (failed < 30)
            $display(
                "  inner step %0d lane %0d: got %0d expected %0d",
                e.step,
                n,
                int'(in_rd_llr[n]),
                e.exp_llr[n]
            );
        end
      end
      check(ok, "inner read data");
    end
    while (ol_q.size() > 0 && ol_q[0].due <= cyc) begin
      rd_exp_t e;
      bit      ok;
      e  = ol_q.pop_front();
      ok = e.due == cyc;
      for (int n = 0; n < OL_LANES; n++) begin
        bit use_got;
        use_got = ol_rd_use[n/2][n%2];
        ol_kept_pos[e.step][n] = int'(ol_rd_pos[n/2][n%2]);
        ol_kept_use[e.step][n] = use_got;
        if (use_got != e.exp_use[n]) ok = 1'b0;
        if (e.exp_use[n] && int'(ol_rd_pos[n/2][n%2]) != e.exp_pos[n]) ok = 1'b0;
        if (e.exp_chk[n] && int'(ol_rd_llr[n/2][n%2]) != e.exp_llr[n]) ok = 1'b0;
        if (!ok && failed < 30)
          $display(
              "  outer step %0d lane %0d: use %0d/%0d pos %0d/%0d llr %0d/%0d",
              e.step,
              n,
              use_got,
              e.exp_use[n],
              ol_rd_pos[n/2][n%2],
              e.exp_pos[n],
              int'(ol_rd_llr[n/2][n%2]),
              e.exp_llr[n]
          );
      end
      check(ok, "outer read data, positions and use flags");
    end
  endtask

  task automatic check_ecc();
    if (ecc_sec || ecc_ded) begin
      bit ok;
      ok = ecc_q.size() > 0 && ecc_q[0].due <= cyc && cyc <= ecc_q[0].due + 2 &&
          ecc_q[0].slot == int'(ecc_slot) && ecc_q[0].ded == ecc_ded && ecc_sec != ecc_ded;
      check(ok, $sformatf(
            "ecc event sec %0d ded %0d slot %0d, %0d expected, first due %0d",
            ecc_sec,
            ecc_ded,
            ecc_slot,
            ecc_q.size(),
            (ecc_q.size() > 0) ? ecc_q[0].due : -1
            ));
      if (ecc_q.size() > 0) void'(ecc_q.pop_front());
      if (ok) inj_seen++;
    end
    if (ecc_q.size() > 0 && cyc > ecc_q[0].due + 2) begin
      check(1'b0, "expected ecc event missing");
      void'(ecc_q.pop_front());
    end
  endtask

  task automatic run_cycle();
    @(negedge clk);
    check_returns();
    check_ecc();
    inj_arm    = 1'b0;
    inj_double = 1'b0;
    inner_cycle();
    outer_cycle();
  endtask

  // one phase runs an inner pass and an outer pass on the two slots at once
  task automatic run_phase(input int phase, input mode_e mode, input rate_e rate);
    int inner_slot;
    int arm_at;
    inner_slot = phase % 2;
    if (phase == 0) inner_start(0, mode, 1'b1);
    else if (phase == 1) inner_start(1, mode, 1'b1);
    else inner_start(inner_slot, mode, 1'b0);
    if (phase > 0) outer_start(1 - inner_slot, rate);
    arm_at = (phase >= 2 && phase <= 3) ? cyc + 400 + int'($urandom_range(0, 400)) : -1;
    while (in_active || ol_active) begin
      run_cycle();
      if (cyc == arm_at) begin
        inj_arm            = 1'b1;
        inj_double         = phase == 3;
        inj_pending        = 1'b1;
        inj_pending_double = phase == 3;
      end
    end
    repeat (LAT + 3) run_cycle();
    check(in_q.size() == 0 && ol_q.size() == 0 && ecc_q.size() == 0, "phase drained");
  endtask

  // an inner pass cancelled after some reads and before its first write, then the first pass
  // of the next codeword on that slot, then a pass that reads what the first pass wrote
  task automatic cancel_then_first(input int slot, input mode_e mode, input int reads);
    int start_passed;
    start_passed = passed;
    in_hold_wr   = 1'b1;
    inner_start(slot, mode, 1'b0);
    while (in_k_rd < reads) run_cycle();
    in_active  = 1'b0;
    in_hold_wr = 1'b0;
    repeat (LAT + 3) run_cycle();
    inner_start(slot, mode, 1'b1);
    while (in_active) run_cycle();
    repeat (LAT + 3) run_cycle();
    inner_start(slot, mode, 1'b0);
    while (in_active) run_cycle();
    repeat (LAT + 3) run_cycle();
    check(in_q.size() == 0 && ecc_q.size() == 0, "cancelled pass then first pass drained");
    $display("pass cancelled after %0d reads, then a first pass on slot %0d: %0d checks passed",
             reads, slot, passed - start_passed);
  endtask

  // inner read of one symbol of every segment at M = 16, outside a pass
  task automatic direct_read(input int slot, input int sym);
    rd_exp_t e;
    in_rd_valid = 1'b1;
    in_rd_slot  = slot_id_t'(slot);
    in_rd_mode  = MODE_M16;
    for (int t = 0; t < MAX_SEGS; t++) in_rd_sym[t] = sym_idx_t'(945 * t + sym);
    e.due   = cyc + LAT;
    e.outer = 1'b0;
    e.step  = sym;
    e.lanes = IL_LANES;
    for (int n = 0; n < IL_LANES; n++) begin
      expect_entry(slot, 4 * (945 * (n / 4) + sym) + n % 4, e.due, e.exp_llr[n], e.exp_chk[n]);
    end
    in_q.push_back(e);
  endtask

  initial begin
    int seed;
    passed      = 0;
    failed      = 0;
    cyc         = 0;
    inj_pending = 1'b0;
    inj_placed  = 0;
    inj_seen    = 0;
    for (int s = 0; s < N_SLOT; s++) for (int y = 0; y < N_CODED; y++) corrupt[s][y] = 2'd0;
    in_active  = 1'b0;
    in_hold_wr = 1'b0;
    ol_active  = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n       = 1'b0;
    inj_arm     = 1'b0;
    inj_double  = 1'b0;
    in_rd_valid = 1'b0;
    in_wr_valid = 1'b0;
    ol_rd_valid = 1'b0;
    ol_wr_valid = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    for (int mode = 0; mode < 4; mode++) begin
      for (int rate = 0; rate < 2; rate++) begin
        int sec_before;
        for (int s = 0; s < N_SLOT; s++) for (int y = 0; y < N_CODED; y++) ref_ok[s][y] = 1'b0;
        sec_before = passed;
        for (int phase = 0; phase < N_PHASES; phase++) begin
          run_phase(phase, mode_e'(mode), rate_e'(rate));
        end
        $display("mode %0d rate %0d: %0d checks passed", mode, rate, passed - sec_before);
      end
    end
    cancel_then_first(0, MODE_M16, 5);
    cancel_then_first(1, MODE_M16, 40);
    cancel_then_first(0, MODE_M128, 70);

    // a write is seen by a read issued in the next cycle, on both sides. Each symbol is read
    // before it is written, as in a pass, so that the checker finds every entry read by its lane.
    for (int k = 0; k < 8; k++) begin
      int sym;
      sym = int'($urandom_range(0, 900));
      @(negedge clk);
      check_returns();
      check_ecc();
      ol_rd_valid = 1'b0;
      ol_wr_valid = 1'b0;
      in_wr_valid = 1'b0;
      direct_read(k % 2, sym);

      @(negedge clk);
      check_returns();
      check_ecc();
      in_rd_valid = 1'b0;
      in_wr_valid = 1'b1;
      in_wr_slot  = slot_id_t'(k % 2);
      in_wr_mode  = MODE_M16;
      in_wr_mask  = '1;
      for (int t = 0; t < MAX_SEGS; t++) in_wr_sym[t] = sym_idx_t'(945 * t + sym);
      for (int n = 0; n < IL_LANES; n++) begin
        int pos;
        pos = 4 * (945 * (n / 4) + sym) + n % 4;
        in_wr_llr[n] = to_llr(rand_llr());
        ref_llr[k%2][pos] = int'(in_wr_llr[n]);
        ref_ok[k%2][pos] = 1'b1;
        note_write(k % 2, pos);
      end

      @(negedge clk);
      check_returns();
      check_ecc();
      in_wr_valid = 1'b0;
      direct_read(k % 2, sym);
    end
    @(negedge clk);
    check_returns();
    check_ecc();
    in_rd_valid = 1'b0;
    repeat (LAT + 3) begin
      @(negedge clk);
      check_returns();
      check_ecc();
    end
    check(in_q.size() == 0, "write then read drained");

    check(inj_placed == 16 && inj_seen >= inj_placed, "every injected entry was reported");
    $display("%0d entries injected, %0d ecc events seen", inj_placed, inj_seen);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_ileave: failures");
    $finish;
  end

endmodule
