// a one-cycle cancel in the cycle after the start, while the pass initialises, and a fresh first
// pass on the same slot behind it
task automatic run_init_cancel(input int m, input int seed, input int rate23);
  int h;
  int cycles;
  ap_plans_t plans;
  plans = single_plan(3000, 150, 2000);
  h = make_codeword(m, seed, rate23, 1, plans);
  load_channel(h, m, 0);

  cancel_in_init = 1'b1;
  run_pass(h, m, seed, 1, 0, 0, plans, 0, 0, 0, cycles);
  cancel_in_init = 1'b0;
  if (cycles > CANCEL_DONE_LIMIT) fail($sformatf("done %0d cycles after a cancel at the start",
                                                 cycles));
  count_result($sformatf("M %0d cancel while initialising", 1 << m));

  run_pass(h, m, seed, 1, 0, 0, plans, 0, 0, 0, cycles);
  count_result($sformatf("M %0d first pass after the early cancel", 1 << m));
  run_pass(h, m, seed, 3, 0, 0, plans, 0, 0, 0, cycles);
  count_result($sformatf("M %0d second pass after the early cancel", 1 << m));
  apz_m_free(h);
endtask
