  // quiet restart between the phases of a test
  task automatic next_phase(input logic [N_APERTURE-1:0] enable, input int delay[4],
                            input int base);
    drain();
    configure(enable, delay, base);
    request_restart();
  endtask

  // unequal delays, three of them not whole beats and one of 31 whole beats, independent valid
  // gaps and arrival skew up to the 32-beat limit on the undelayed numbers, across the number wrap;
  // then every aperture valid in every cycle, the others held back until aperture 0 runs 32 beats
  // ahead of them in arrival. The budget holds both, so no beat may be late or absent.
  task automatic run_skew();
    int delay[4] = '{499, 0, 200, 37};
    int pct[4] = '{90, 45, 75, 30};
    erase_pct   = 20;
    limit_pairs = 1'b1;
    start('1, delay, 16'hFA00);
    for (int a = 0; a < N_APERTURE; a++) begin
      pace[a] = PACE_RANDOM;
      valid_pct[a] = pct[a];
      lead_max[a] = 31;
    end
    wait_cycles(12000);
    if (N_APERTURE > 1) begin
      next_phase('1, delay, 16'h7000);
      pace_all(100, 31);
      wait_cycles(200);
      for (int a = 1; a < N_APERTURE; a++) pace[a] = PACE_STOPPED;
      wait_cycles(80);
      pace_all(100, 31);
      wait_cycles(3000);
    end
    drain();
    for (int a = 0; a < N_APERTURE; a++) begin
      check(apz_m_comb_late(model, a) == 0 && apz_m_comb_absent(model, a) == 0, $sformatf(
            "skew within the budget: aperture %0d has %0d late and %0d absent beats",
            a,
            apz_m_comb_late(
                model, a
            ),
            apz_m_comb_absent(
                model, a
            )
            ));
    end
    intended = '{COMB_STORED, COMB_COMPLETE, COMB_SHIFT, COMB_WRAP};
    if (N_APERTURE > 1) begin
      intended.push_back(COMB_LEAD_LIMIT);
      intended.push_back(COMB_WINDOW_EDGE);
      intended.push_back(COMB_LIMIT_COMPLETE);
    end
  endtask

  // the last aperture is enabled and silent after the restart, then joins; then it stops and a
  // restart cuts its absent run at 20 beats, so that the run after the restart starts from 0
  task automatic run_silent();
    int delay[4] = '{0, 21, 64, 130};
    start('1, delay, 1000);
    pace_all(80, 40);
    pace[N_APERTURE-1] = PACE_STOPPED;
    wait_cycles(3000);
    pace_all(80, 31);
    place(N_APERTURE - 1, 10);
    wait_cycles(3000);
    for (int i = 0; i < 3; i++) begin
      pace_all(80, 40);
      pace[N_APERTURE-1] = PACE_STOPPED;
      while (absent_streak[N_APERTURE-1] < 20) @(negedge clk);
      request_restart();
      wait_cycles(300);
      pace_all(80, 31);
      place(N_APERTURE - 1, 10);
      wait_cycles(500);
    end
    intended = '{COMB_FORCED_SILENT, COMB_RUN, COMB_COMPLETE, COMB_RUN_CUT};
  endtask

  // even apertures valid on even cycles and odd ones on odd cycles, then each half one beat
  // ahead of the other
  task automatic run_alternate();
    int delay[4] = '{0, 16, 3, 35};
    start('1, delay, 16'h1234);
    for (int a = 0; a < N_APERTURE; a++) begin
      pace[a] = PACE_ALTERNATE;
      lead_max[a] = 31;
    end
    wait_cycles(4000);
    for (int ahead = 0; ahead < 2; ahead++) begin
      next_phase('1, delay, 16'h4000 + 16'h1000 * ahead);
      for (int a = 0; a < N_APERTURE; a++) begin
        if (a % 2 == ahead) number[a] = (number[a] + 1) & 16'hFFFF;
        pace[a] = PACE_ALTERNATE;
      end
      wait_cycles(4000);
    end
    intended = '{COMB_COMPLETE, COMB_LATE_BEFORE, COMB_SHOWN_NONE};
  endtask

  // aperture 1 stops, returns where it stopped and is late, then joins the present beats;
  // aperture 0 stops and returns at the present beats
  task automatic run_stop();
    int delay[4] = '{5, 40, 300, 0};
    start('1, delay, 16'hFF00);
    pace_all(85, 31);
    wait_cycles(2000);
    pace_all(85, 40);
    pace[1] = PACE_STOPPED;
    wait_cycles(400);
    pace[1] = PACE_RANDOM;
    wait_cycles(300);
    pace_all(85, 31);
    place(1, 10);
    wait_cycles(1500);
    pace_all(85, 40);
    pace[0] = PACE_STOPPED;
    wait_cycles(600);
    pace_all(85, 31);
    place(0, 10);
    wait_cycles(1500);
    intended = '{COMB_FORCED, COMB_RUN, COMB_LATE_BEFORE, COMB_JUMP, COMB_COMPLETE};
  endtask

  // numbers that jump forward and back, to the far end of the skew buffer and past it, across
  // the wrap
  task automatic run_jump();
    int delay[4] = '{0, 33, 100, 17};
    start('1, delay, 16'hFFA0);
    pace_all(80, 31);
    wait_cycles(1500);
    jump(0, 5);
    wait_cycles(1500);
    jump(N_APERTURE - 1, -10);
    wait_cycles(1500);
    place(0, 63);
    wait_cycles(1500);
    place(N_APERTURE - 1, 100);
    wait_cycles(1500);
    jump(N_APERTURE / 2, 20);
    wait_cycles(1500);

    // aperture 0 runs 31 ahead of the stopped others, goes round the circle in two jumps of 32000
    // and comes back onto numbers that its buffer holds
    if (N_APERTURE > 1) begin
      pace_all(100, 31);
      for (int a = 1; a < N_APERTURE; a++) pace[a] = PACE_STOPPED;
      wait_cycles(100);
      place(0, 32000);
      wait_cycles(1);
      place(0, 64000);
      wait_cycles(1);
      place(0, 20);
      wait_cycles(100);
      pace_all(80, 31);
      wait_cycles(1500);
    end
    intended = '{
        COMB_JUMP,
        COMB_WRAP,
        COMB_LATE_OLD,
        COMB_LATE_OUTSIDE,
        COMB_WINDOW_EDGE,
        COMB_SHOWN_NONE
    };
    if (N_APERTURE > 1) intended.push_back(COMB_LATE_HELD);
  endtask

  // repeated numbers, a slow aperture behind forced beats, and beats past the skew buffer
  task automatic run_late();
    int delay[4] = '{0, 50, 20, 7};
    start('1, delay, 16'h8000);
    pace_all(80, 31);
    for (int i = 0; i < 6; i++) begin
      wait_cycles(500);
      jump(i % N_APERTURE, -(1 + i));
    end
    if (N_APERTURE > 1) begin
      pace_all(80, 45);
      valid_pct[N_APERTURE-1] = 40;
      wait_cycles(2000);
      pace_all(80, 31);
    end
    for (int i = 0; i < 4; i++) begin
      wait_cycles(500);
      place(i % N_APERTURE, 64 + 13 * i);
    end
    wait_cycles(1000);
    intended = '{COMB_LATE_OLD, COMB_LATE_OUTSIDE};
    if (N_APERTURE > 1) intended.push_back(COMB_LATE_BEFORE);
  endtask

  // disabled apertures keep sending and are ignored; no aperture enabled in one phase
  task automatic run_disabled();
    logic [3:0] masks[4] = '{4'b0101, 4'b1110, 4'b0000, 4'b1011};
    int delay[4] = '{19, 0, 250, 64};
    start(N_APERTURE'(masks[0]), delay, 16'h0100);
    pace_all(70, 31);
    wait_cycles(2000);
    for (int i = 1; i < 4; i++) begin
      next_phase(N_APERTURE'(masks[i]), delay, 16'h0100 + 16'h2000 * i);
      pace_all(70, 31);
      wait_cycles(2000);
    end
    intended = '{COMB_IGNORED, COMB_COMPLETE};
  endtask

  // settings for a restart: mostly enabled apertures and any delay
  function automatic void settings_random();
    for (int a = 0; a < N_APERTURE; a++) begin
      enable_next[a] = $urandom_range(3) != 0;
      delay_next[a]  = $urandom_range(511);
    end
  endfunction

  // AP_CTRL writes in traffic, two in consecutive cycles, new settings each time while the
  // settings inputs change in every other cycle, and every enabled aperture presenting in the
  // first cycle after each
  task automatic run_restart();
    int delay[4] = '{0, 0, 0, 0};
    start('1, delay, 16'h0200);
    pace_all(75, 31);
    cfg_noise  = 1'b1;
    fill_first = 1'b1;
    for (int i = 0; i < 40; i++) begin
      wait_cycles($urandom_range(30, 600));
      settings_random();
      if (i == 20) restart_req = 1;
      request_restart();
    end
    wait_cycles(1000);
    intended = '{COMB_RESTART, COMB_FIRST_AFTER, COMB_ACROSS_RESTART, COMB_COMPLETE};
  endtask

  // datapath resets of one to four cycles in traffic, with the settings taken in reset; in the
  // second half the last aperture is enabled and stopped, so the combined beats that a reset meets
  // are absent
  task automatic run_reset();
    int delay[4] = '{300, 0, 45, 511};
    start('1, delay, 16'hFFF0);
    pace_all(75, 31);
    cfg_noise  = 1'b1;
    fill_first = 1'b1;
    for (int i = 0; i < 40; i++) begin
      wait_cycles($urandom_range(30, 600));
      settings_random();
      if (i >= 20 && N_APERTURE > 1) begin
        pace_all(75, 40);
        pace[N_APERTURE-1] = PACE_STOPPED;
        enable_next[0] = 1'b1;
        enable_next[N_APERTURE-1] = 1'b1;
      end
      request_reset($urandom_range(1, 4));
    end
    wait_cycles(1000);
    intended = '{COMB_RESET, COMB_FIRST_AFTER, COMB_DROPPED, COMB_COMPLETE};
  endtask

  // a late beat 1 to COMBINE_LAT + 2 cycles before a datapath reset, which the reset discards
  // without its event when it comes in the last COMBINE_LAT - 1 cycles before it, and resets while
  // absent combined beats leave one a cycle, whose beat in the first reset cycle does not reach the
  // ingest
  task automatic run_reset_events();
    int delay[4] = '{0, 0, 0, 0};
    start(N_APERTURE'(1), delay, 16'h0300);
    pace_all(100, 31);
    for (int gap = 1; gap <= COMBINE_LAT + 2; gap++) begin
      wait_cycles(20);
      jump(0, -1);
      wait_cycles(gap);
      request_reset(4);
    end
    if (N_APERTURE > 1) begin
      enable_next[1] = 1'b1;
      request_reset(4);
      pace_all(100, 40);
      pace[1] = PACE_STOPPED;
      for (int i = 0; i < 6; i++) begin
        wait_cycles(60 + i);
        request_reset(1 + i % 4);
      end
    end
    wait_cycles(100);
    intended = '{COMB_RESET, COMB_LATE_OLD, COMB_LATE_DROPPED, COMB_DROPPED};
    if (N_APERTURE > 1) intended.push_back(COMB_FORCED_SILENT);
  endtask
