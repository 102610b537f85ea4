module tb_combine #(
    parameter int unsigned N_APERTURE = 4
);
  import apz_pkg::*;
  import apz_model_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  localparam int unsigned ERRORS_SHOWN = 30;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  // dut ports
  logic                                       rst_n;
  logic      [N_APERTURE-1:0]                 ap_tvalid;
  logic      [N_APERTURE-1:0]                 ap_tready;
  logic      [N_APERTURE-1:0][    BEAT_W-1:0] ap_tdata;
  logic      [N_APERTURE-1:0][AP_TUSER_W-1:0] ap_tuser;
  logic                                       restart;
  logic      [N_APERTURE-1:0]                 cfg_enable;
  ap_delay_t [N_APERTURE-1:0]                 cfg_delay;
  logic                                       out_valid;
  logic      [BEAT_NUM_W-1:0]                 out_beat_num;
  logic      [N_APERTURE-1:0][    BEAT_W-1:0] out_data;
  logic      [N_APERTURE-1:0][     LANES-1:0] out_erased;
  logic      [N_APERTURE-1:0]                 out_absent;
  logic      [N_APERTURE-1:0]                 absent_now;
  logic      [N_APERTURE-1:0]                 ev_late;
  logic      [N_APERTURE-1:0]                 ev_absent;
  logic      [N_APERTURE-1:0]                 ev_absent_run;

  apz_combine #(
      .N_APERTURE(N_APERTURE)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_ap_tvalid    (ap_tvalid),
      .o_ap_tready    (ap_tready),
      .i_ap_tdata     (ap_tdata),
      .i_ap_tuser     (ap_tuser),
      .i_restart      (restart),
      .i_cfg_enable   (cfg_enable),
      .i_cfg_delay    (cfg_delay),
      .o_valid        (out_valid),
      .o_beat_num     (out_beat_num),
      .o_data         (out_data),
      .o_erased       (out_erased),
      .o_absent       (out_absent),
      .o_absent_now   (absent_now),
      .o_ev_late      (ev_late),
      .o_ev_absent    (ev_absent),
      .o_ev_absent_run(ev_absent_run)
  );

  // results
  int passed = 0;
  int failed = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= ERRORS_SHOWN) $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic int diff(input int x, input int y);
    return int'(signed'(16'(x - y)));
  endfunction

  // model and cycle count
  int model;
  int cycle = 0;
  int next_out = 0;
  int beats_accepted = 0;
  int beats_combined = 0;

  // stimulus per aperture
  typedef enum int {
    PACE_RANDOM,
    PACE_ALTERNATE,
    PACE_STOPPED
  } pace_e;

  pace_e                  pace               [N_APERTURE];
  int                     valid_pct          [N_APERTURE];
  int                     phase              [N_APERTURE];
  int                     lead_max           [N_APERTURE];
  int                     number             [N_APERTURE];
  int                     jump_by            [N_APERTURE];
  bit                     jump_pending       [N_APERTURE];
  int                     place_ahead        [N_APERTURE];
  bit                     place_pending      [N_APERTURE];
  int                     erase_pct = 10;
  bit                     limit_pairs = 1'b0;

  // settings: those written and those latched at the last restart
  logic  [N_APERTURE-1:0] enable_next;
  int                     delay_next         [N_APERTURE];
  logic  [N_APERTURE-1:0] enable_now;
  int                     delay_now          [N_APERTURE];
  bit                     cfg_noise = 1'b0;
  bit                     fill_first = 1'b0;
  int                     restart_req = 0;
  int                     reset_req = 0;
  int                     reset_left = 0;
  bit                     starting;

  // events seen at the ports, and the bounds the model sets on them: a late beat taken in cycle c
  // pulses by c + COMBINE_LAT + 1 unless a reset drops it, an absence or absent run of a combined
  // beat that reaches the ingest in cycle o pulses in o or o + 1
  localparam int unsigned HISTORY = 8;

  longint                  late_seen       [N_APERTURE];
  longint                  absent_seen     [N_APERTURE];
  longint                  run_seen        [N_APERTURE];
  longint                  late_history    [   HISTORY] [N_APERTURE];
  longint                  absent_now_bound[N_APERTURE];
  longint                  absent_before   [N_APERTURE];
  longint                  run_now_bound   [N_APERTURE];
  longint                  run_before      [N_APERTURE];

  // absent flags of the last combined beat that reached the ingest, shown by o_absent_now in that
  // cycle or the next. After a restart in cycle R they may read 0 once the last beat before it has
  // reached the ingest, and must from R + COMBINE_LAT + 2, where the ingest has acted on it.
  logic   [N_APERTURE-1:0] status_now;
  logic   [N_APERTURE-1:0] status_before;
  int                      clear_at = -1;
  int                      zero_from = -1;

  // absent combined beats in a row of each aperture, which tests wait on
  int                      absent_streak   [N_APERTURE];

  // expected combined beat of this cycle, which is not compared in a reset cycle
  function automatic void compare_output(input int c);
    bit expected;
    int n;
    logic [N_APERTURE-1:0] absent;
    expected = next_out < apz_m_comb_outputs(model) && apz_m_comb_out_cycle(model, next_out) == c;
    if (expected) begin
      n = apz_m_comb_out_number(model, next_out);
      absent = N_APERTURE'(apz_m_comb_out_absent(model, next_out));
    end
    if (!rst_n) begin
      check(!expected, "combined beat expected in a reset cycle");
    end else if (out_valid !== expected) begin
      check(1'b0, expected ? $sformatf("combined beat %0d missing", n) : $sformatf(
            "combined beat %0d not expected", out_beat_num));
    end else if (expected) begin
      check(int'(out_beat_num) == n, $sformatf("combined beat %0d has number %0d", n, out_beat_num
            ));
      for (int a = 0; a < N_APERTURE; a++) begin
        check(out_data[a] == BEAT_W'(apz_m_comb_out_data(model, next_out, a)), $sformatf(
              "beat %0d aperture %0d data %h, expected %h",
              n,
              a,
              out_data[a],
              apz_m_comb_out_data(
                  model, next_out, a
              )
              ));
        check(int'(out_erased[a]) == apz_m_comb_out_erased(model, next_out, a), $sformatf(
              "beat %0d aperture %0d erased %h, expected %h",
              n,
              a,
              out_erased[a],
              apz_m_comb_out_erased(
                  model, next_out, a
              )
              ));
      end
      check(out_absent == absent, $sformatf("beat %0d absent %b, expected %b", n, out_absent, absent
            ));
    end

    status_before = status_now;
    if (clear_at == c) begin
      status_now = '0;
      clear_at   = -1;
      zero_from  = -1;
    end
    for (int a = 0; a < N_APERTURE; a++) begin
      absent_before[a] = absent_now_bound[a];
      run_before[a] = run_now_bound[a];
    end
    if (expected) begin
      status_now = absent;
      if (zero_from >= 0 && c >= zero_from) zero_from = -1;
      for (int a = 0; a < N_APERTURE; a++) begin
        absent_streak[a] = absent[a] ? absent_streak[a] + 1 : 0;
        absent_now_bound[a] += longint'(absent[a]);
        run_now_bound[a] += longint'(apz_m_comb_out_run(model, next_out) >> a) & 1;
      end
      next_out++;
      beats_combined++;
    end
  endfunction

  // a count outside its bounds fails once and is then taken as the nearest bound
  function automatic void bound(inout longint seen, input longint lower, input longint upper,
                                input string what);
    check(seen >= lower && seen <= upper, $sformatf(
          "%s: %0d events, expected %0d to %0d", what, seen, lower, upper));
    if (seen < lower) seen = lower;
    if (seen > upper) seen = upper;
  endfunction

  function automatic void check_events(input int c);
    longint lower;
    for (int a = 0; a < N_APERTURE; a++) begin
      late_history[c%HISTORY][a] = apz_m_comb_late(model, a);
      late_seen[a] += longint'(ev_late[a]);
      absent_seen[a] += longint'(ev_absent[a]);
      run_seen[a] += longint'(ev_absent_run[a]);
      lower = c > COMBINE_LAT ? late_history[(c-COMBINE_LAT-1)%HISTORY][a] : 0;
      bound(late_seen[a], lower, late_history[c%HISTORY][a], $sformatf("aperture %0d late", a));
      bound(absent_seen[a], absent_before[a], absent_now_bound[a], $sformatf(
            "aperture %0d absent", a));
      bound(run_seen[a], run_before[a], run_now_bound[a], $sformatf("aperture %0d absent run", a));
    end
    if (rst_n) begin
      check(
          absent_now == status_now || absent_now == status_before ||
                (zero_from >= 0 && c >= zero_from && absent_now == '0),
          $sformatf("absent now %b, expected %b or %b", absent_now, status_now, status_before));
    end
  endfunction

  // the late beats that a reset drops leave the history, so that no event is due for them
  function automatic void forget_dropped_late();
    for (int i = 0; i < HISTORY; i++) begin
      for (int a = 0; a < N_APERTURE; a++) begin
        if (late_history[i][a] > apz_m_comb_late(model, a)) begin
          late_history[i][a] = apz_m_comb_late(model, a);
        end
      end
    end
  endfunction

  // the cycle that ends at this edge
  function automatic void monitor(input int c);
    check(ap_tready == {N_APERTURE{rst_n}}, $sformatf("ready %b with reset %b", ap_tready, rst_n));
    for (int a = 0; a < N_APERTURE; a++) begin
      if (rst_n && ap_tvalid[a]) begin
        apz_m_comb_beat(model, c, a, longint'(ap_tdata[a]), int'(ap_tuser[a]));
        number[a] = int'(ap_tuser[a][AP_TUSER_W-1-:BEAT_NUM_W]) + 1;
        beats_accepted++;
      end
    end
    if (!rst_n || restart) begin
      for (int a = 0; a < N_APERTURE; a++) begin
        apz_m_comb_config(model, a, int'(cfg_enable[a]), int'(cfg_delay[a]));
        delay_now[a] = int'(cfg_delay[a]);
      end
      enable_now = cfg_enable;
      if (!rst_n) begin
        apz_m_comb_reset(model, c);
        forget_dropped_late();
        status_now = '0;
        status_before = '0;
        clear_at = -1;
        zero_from = -1;
      end else begin
        apz_m_comb_restart(model, c);
        clear_at  = c + COMBINE_LAT + 1;
        zero_from = c + 1;
        if (apz_m_comb_outputs(model) > next_out) begin
          zero_from = apz_m_comb_out_cycle(model, apz_m_comb_outputs(model) - 1) + 1;
        end
      end
    end
    apz_m_comb_run(model, c);
    compare_output(c);
    check_events(c);
  endfunction

  // inputs of the next cycle
  function automatic void drive(input int c);
    int t;
    bit t_defined;
    bit in_reset;
    bit first_after;
    bit do_restart;
    bit want[N_APERTURE];
    int n[N_APERTURE];
    bit at_limit[N_APERTURE];
    int lead;
    t_defined = apz_m_comb_next(model, t) != 0;

    in_reset  = 1'b0;
    if (reset_req > 0) begin
      reset_left = reset_req;
      reset_req  = 0;
    end
    if (reset_left > 0) begin
      in_reset = 1'b1;
      reset_left--;
    end
    do_restart = !in_reset && restart_req > 0;
    if (do_restart) restart_req--;
    first_after = (!rst_n && !in_reset) || restart;
    rst_n   <= !in_reset;
    restart <= do_restart;

    // settings are read in reset and with a restart only
    for (int a = 0; a < N_APERTURE; a++) begin
      if (in_reset || do_restart || !cfg_noise) begin
        cfg_enable[a] <= enable_next[a];
        cfg_delay[a]  <= ap_delay_t'(delay_next[a]);
      end else begin
        cfg_enable[a] <= 1'($urandom);
        cfg_delay[a]  <= ap_delay_t'($urandom);
      end
    end

    // beats wanted, then the lead limit on the undelayed number
    for (int a = 0; a < N_APERTURE; a++) begin
      case (pace[a])
        PACE_RANDOM: want[a] = int'($urandom_range(99)) < valid_pct[a];
        PACE_ALTERNATE: want[a] = ((c + 1) % 2) == phase[a];
        default: want[a] = 1'b0;
      endcase
      if (fill_first && first_after && pace[a] != PACE_STOPPED) want[a] = 1'b1;
      n[a] = number[a];
      if (want[a] && jump_pending[a]) begin
        n[a] = n[a] + jump_by[a];
        jump_pending[a] = 1'b0;
      end
      at_limit[a] = 1'b0;
      if (place_pending[a] && t_defined) begin
        n[a] = t + place_ahead[a] - (delay_now[a] >> 4);
        want[a] = 1'b1;
        place_pending[a] = 1'b0;
      end else if (want[a] && t_defined && enable_now[a] && lead_max[a] >= 0) begin
        lead = diff(n[a], t);
        if (lead > lead_max[a]) begin
          at_limit[a] = limit_pairs && lead == lead_max[a] + 1;
          want[a] = 1'b0;
        end
      end
    end

    // one beat past the limit when every other enabled aperture holds beat t or presents it now
    for (int a = 0; a < N_APERTURE; a++) begin
      if (at_limit[a]) begin
        want[a] = 1'b1;
        for (int b = 0; b < N_APERTURE; b++) begin
          int last;
          bit holds;
          bit presents;
          holds = apz_m_comb_last(model, b, last) != 0 && diff(last, t) >= 0;
          presents = want[b] && !at_limit[b] && diff(n[b] + (delay_now[b] >> 4), t) == 0;
          if (b != a && enable_now[b] && !holds && !presents) want[a] = 1'b0;
        end
      end
    end

    for (int a = 0; a < N_APERTURE; a++) begin
      number[a] = n[a] & 16'hFFFF;
      ap_tvalid[a] <= in_reset ? 1'($urandom) : want[a];
      ap_tdata[a]  <= {$urandom, $urandom};
      ap_tuser[a]  <= {16'(n[a]), erase_mask()};
    end
  endfunction

  function automatic logic [LANES-1:0] erase_mask();
    logic [LANES-1:0] mask;
    for (int l = 0; l < LANES; l++) mask[l] = int'($urandom_range(99)) < erase_pct;
    return mask;
  endfunction

  always @(posedge clk) begin
    if (!starting) begin
      monitor(cycle);
      drive(cycle);
    end
    cycle++;
  end

  // sequencing, with knobs changed on the falling edge
  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic request_restart();
    restart_req++;
    while (restart_req > 0) @(negedge clk);
    @(negedge clk);
  endtask

  task automatic request_reset(input int length);
    reset_req = length;
    @(negedge clk);
    while (reset_left > 0) @(negedge clk);
    @(negedge clk);
  endtask

  // settings, and beat numbers that pair at the delayed number base
  task automatic configure(input logic [N_APERTURE-1:0] enable, input int delay[4], input int base);
    for (int a = 0; a < N_APERTURE; a++) begin
      enable_next[a] = enable[a];
      delay_next[a] = delay[a];
      number[a] = (base - (delay[a] >> 4)) & 16'hFFFF;
    end
  endtask

  function automatic void pace_all(input int pct, input int lead);
    for (int a = 0; a < N_APERTURE; a++) begin
      pace[a] = PACE_RANDOM;
      valid_pct[a] = pct;
      lead_max[a] = lead;
    end
  endfunction

  function automatic void stop_all();
    for (int a = 0; a < N_APERTURE; a++) pace[a] = PACE_STOPPED;
  endfunction

  function automatic void jump(input int a, input int by);
    jump_by[a] = by;
    jump_pending[a] = 1'b1;
  endfunction

  function automatic void place(input int a, input int ahead);
    place_ahead[a]   = ahead;
    place_pending[a] = 1'b1;
  endfunction

  // inputs stopped until every combined beat the model holds has left, then the event counts
  task automatic drain();
    stop_all();
    wait_cycles(COMBINE_LAT + 8);
    while (next_out < apz_m_comb_outputs(model)) @(negedge clk);
    wait_cycles(8);
    for (int a = 0; a < N_APERTURE; a++) begin
      check(
          late_seen[a] == apz_m_comb_late(model, a), $sformatf(
          "aperture %0d: %0d late events, expected %0d", a, late_seen[a], apz_m_comb_late(model, a)
          ));
      check(absent_seen[a] == apz_m_comb_absent(model, a), $sformatf(
            "aperture %0d: %0d absent events, expected %0d",
            a,
            absent_seen[a],
            apz_m_comb_absent(
                model, a
            )
            ));
      check(run_seen[a] == apz_m_comb_absent_runs(model, a), $sformatf(
            "aperture %0d: %0d absent-run events, expected %0d",
            a,
            run_seen[a],
            apz_m_comb_absent_runs(
                model, a
            )
            ));
    end
  endtask

  // hard start: reset with the test's settings
  task automatic start(input logic [N_APERTURE-1:0] enable, input int delay[4], input int base);
    configure(enable, delay, base);
    request_reset(4);
  endtask

  // cases each test must reach
  int intended[$];

  `include "tb_combine_tests.svh"

  function automatic void report_cases();
    string line;
    for (int k = 0; k < COMB_CASES; k++) begin
      $display("case %-48s %0d", apz_m_comb_case_name(k), apz_m_comb_case(model, k));
    end
    line = "";
    foreach (intended[i]) begin
      line = {
        line,
        $sformatf(
            "%s%s %0d",
            i ? ", " : "",
            apz_m_comb_case_name(
                intended[i]
            ),
            apz_m_comb_case(
                model, intended[i]
            )
        )
      };
      check(apz_m_comb_case(model, intended[i]) > 0, $sformatf(
            "case not reached: %s", apz_m_comb_case_name(intended[i])));
    end
    $display("intended cases: %s", line);
    $display("%0d beats accepted, %0d combined beats compared", beats_accepted, beats_combined);
  endfunction

  string test_name;
  int unsigned seed = 1;
  int watchdog_limit = 400000;

  always @(posedge clk) begin
    if (cycle > watchdog_limit) begin
      check(1'b0, "cycle watchdog expired");
      finish_test();
    end
  end

  function automatic void finish_test();
    report_cases();
    check(next_out == apz_m_comb_outputs(model), $sformatf(
          "%0d combined beats of the model never compared", apz_m_comb_outputs(model) - next_out));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "combiner test failed");
    $finish;
  endfunction

  initial begin
    starting = 1'b1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "skew";
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    model = apz_m_comb_new(N_APERTURE, COMBINE_LAT);
    check(apz_m_comb_cases() == COMB_CASES, "case list of the model and the testbench differ");
    rst_n = 1'b0;
    restart = 1'b0;
    ap_tvalid = '0;
    ap_tdata = '0;
    ap_tuser = '0;
    cfg_enable = '0;
    cfg_delay = '0;
    enable_next = '0;
    enable_now = '0;
    status_now = '0;
    status_before = '0;
    for (int a = 0; a < N_APERTURE; a++) begin
      pace[a] = PACE_STOPPED;
      valid_pct[a] = 0;
      phase[a] = a % 2;
      lead_max[a] = -1;
      number[a] = 0;
      jump_pending[a] = 1'b0;
      place_pending[a] = 1'b0;
      delay_next[a] = 0;
      delay_now[a] = 0;
      late_seen[a] = 0;
      absent_seen[a] = 0;
      run_seen[a] = 0;
      absent_now_bound[a] = 0;
      absent_before[a] = 0;
      absent_streak[a] = 0;
      run_now_bound[a] = 0;
      run_before[a] = 0;
      for (int i = 0; i < HISTORY; i++) late_history[i][a] = 0;
    end
    $display("test %s seed %0d apertures %0d latency %0d", test_name, seed, N_APERTURE,
             COMBINE_LAT);
    @(negedge clk);
    starting = 1'b0;

    case (test_name)
      "skew": run_skew();
      "silent": run_silent();
      "alternate": run_alternate();
      "stop": run_stop();
      "jump": run_jump();
      "late": run_late();
      "disabled": run_disabled();
      "restart": run_restart();
      "reset": run_reset();
      "reset-events": run_reset_events();
      default: check(1'b0, {"unknown test ", test_name});
    endcase
    drain();
    finish_test();
  end

endmodule
