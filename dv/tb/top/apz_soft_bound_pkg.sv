package apz_soft_bound_pkg;

  // cycles of a drain in which the slave stalls neither channel: one a beat of W_AHEAD bursts of
  // MAX_BURST beats, one for the address and one for an idle load
  function automatic int unsigned drain_limit(input int unsigned w_ahead,
                                              input int unsigned max_burst);
    return w_ahead * max_burst + 2;
  endfunction

  // the drain, then DP_RST_CYCLES + 2 fixed cycles and the return of acceptance
  function automatic int unsigned soft_limit(
      input int unsigned w_ahead, input int unsigned max_burst, input int unsigned dp_rst_cycles);
    return drain_limit(w_ahead, max_burst) + dp_rst_cycles + 3;
  endfunction

  // every unstalled drain cycle costs at most slave_wait + 1 cycles with a slave that takes each
  // address and beat within slave_wait cycles of its offer
  function automatic int unsigned soft_fair(
      input int unsigned w_ahead, input int unsigned max_burst, input int unsigned dp_rst_cycles,
      input int unsigned slave_wait);
    return (slave_wait + 1) * drain_limit(w_ahead, max_burst) + dp_rst_cycles + 3;
  endfunction

endpackage
