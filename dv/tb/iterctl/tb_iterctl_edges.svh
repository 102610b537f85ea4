// a siso that never answers the cancel of a double-bit stop: the stuck flag rises 1,024 cycles
// after the cancel, holds for hold_cycles, and the datapath reset clears it
task automatic run_deaf(input bit inner, input int hold_cycles);
  int first;
  int start;
  int cancel_at;
  bit cancel_seen;
  first = n_cw;
  if (inner) in_deaf = 1'b1;
  else out_deaf = 1'b1;
  plan_cw(8, RATE_1_2, 6, 1'b0, 0);
  if (inner) cws[n_cw-1].ded_ch_inner = 1;
  else cws[n_cw-1].ded_il_outer = 1;

  start = cyc;
  cancel_seen = 1'b0;
  while (!cancel_seen && cyc < start + 20_000) begin
    @(posedge clk);
    cancel_seen = inner ? in_cancel : out_cancel;
  end
  cancel_at = cyc;
  check(cancel_seen, $sformatf("%s pass cancelled on the double-bit error",
                               inner ? "inner" : "outer"));
  while (!wdog_stuck && cyc < cancel_at + 2_000) @(posedge clk);
  check(wdog_stuck, "unanswered cancel raises the stuck flag");
  check(cyc - cancel_at >= 1024, $sformatf("stuck flag %0d cycles after the cancel, bound 1,024",
                                           cyc - cancel_at));
  check(cyc - cancel_at <= 1024 + 4, $sformatf("stuck flag %0d cycles after the cancel",
                                               cyc - cancel_at));
  start = cyc;
  while (cyc < start + hold_cycles) begin
    @(posedge clk);
    if (!wdog_stuck) begin
      check(1'b0, $sformatf("stuck flag fell %0d cycles into the hold", cyc - start));
      break;
    end
  end
  check(!cws[first].recorded, "no record while the pass stays cancelled");

  reset_models();
  in_deaf  = 1'b0;
  out_deaf = 1'b0;
  repeat (3) @(posedge clk);
  rst_n <= 1'b1;
  for (int c = first; c < n_cw; c++) begin
    if (!cws[c].recorded) begin
      cws[c].lost = 1'b1;
      lost++;
    end
  end
  offer_next  = n_cw;
  commit_next = n_cw;
  @(posedge clk);
  check(!wdog_stuck && idle, "reset clears the stuck flag and the codewords");
  plan_cw(9, RATE_2_3, 3, 1'b1, 2);
  plan_cw(9, RATE_1_2, 2, 1'b0, 1);
  wait_records(n_cw, "after the stuck siso");
endtask

task automatic test_edges();
  // an abort or watchdog expiry from three to twelve cycles after the done of outer pass 1: a
  // pass that ends the decode keeps its result, and one that does not is stopped after it
  hook_busy_low = 1'b1;
  for (int wdog = 0; wdog < 2; wdog++) begin
    for (int at = -3; at >= -12; at--) begin
      for (int ends = 0; ends < 2; ends++) begin
        int c;
        c = n_cw;
        plan_cw(60 + c % 100, RATE_1_2, 4, 1'b1, ends);
        if (wdog != 0) cws[c].expect_wdog = ends == 0;
        else cws[c].expect_abort = ends == 0;
        hook_job  = cws[c].desc.job;
        hook_pass = 1;
        hook_at   = at;
        hook_wdog = wdog != 0;
        hook_cw   = c;
        wait_records(n_cw, $sformatf("%s %0d cycles after the done of a pass that %s",
                                     wdog ? "expiry" : "abort", -at,
                                     ends ? "ends the decode" : "does not end it"));
        check(hook_cw < 0 && hook_delay == 0, "stop request placed");
        check(cws[c].outer_done == 1, "one outer pass completed before the stop");
        wdog_cycles <= '0;
        @(posedge clk);
      end
    end
  end
  hook_busy_low = 1'b0;

  // stuck sisos held past the saturation of the stop age
  run_deaf(1'b1, 2_100);
  run_deaf(1'b0, 2_100);
endtask
