package apz_live_bound_pkg;

  // cycles from the oldest unreported codeword's take by the dma to its record: the ring wait, and
  // per beat still to fetch, per burst address and per burst response the cost of each step
  function automatic int unsigned record_limit(
      input int unsigned frame_beats, input int unsigned status_beats, input int unsigned max_burst,
      input int unsigned rd_lat, input int unsigned slave_wait, input int unsigned resp_wait,
      input int unsigned ring_wait);
    int unsigned transfer;
    int unsigned fetch;
    int unsigned bursts;
    transfer = slave_wait + 1;
    fetch = transfer + rd_lat + 3;
    bursts = (frame_beats + max_burst - 1) / max_burst + 1;
    return 6 + ring_wait + fetch * (frame_beats + status_beats) +
        (transfer + 2 + resp_wait + 2) * bursts;
  endfunction

  // cycles between two records while a codeword is unreported: the front-end offer, every pass
  // and crc wait of the oldest codeword with a pass of another codeword ahead of each of its own,
  // the release, and the record
  function automatic int unsigned gap_limit(
      input int unsigned record, input int unsigned n_ctx, input int unsigned iter_max,
      input int unsigned pass_max, input int unsigned crc_wait, input int unsigned front_wait);
    int unsigned pass;
    int unsigned done;
    int unsigned wait_in;
    int unsigned wait_out;
    int unsigned check;
    int unsigned iteration;
    pass = pass_max + 2;
    done = n_ctx + 1 + record;
    wait_in = pass + 1;
    wait_out = pass + crc_wait + 3;
    check = crc_wait + 2;
    iteration = wait_in + pass + wait_out + pass + check;
    return front_wait + 2 + done + iter_max * iteration;
  endfunction

  // every codeword has at most positions - 1 codewords ahead of it, each reported within a gap
  function automatic int unsigned age_limit(input int unsigned positions, input int unsigned gap);
    return positions * gap;
  endfunction

endpackage
