package apz_tb_pkg;

  int unsigned checks_passed = 0;
  int unsigned checks_failed = 0;
  int unsigned fail_messages = 0;
  localparam int unsigned FAIL_MESSAGE_LIMIT = 40;

  typedef struct packed {
    logic [63:0] data;
    logic [15:0] user;
  } slot_beat_t;

  // check bookkeeping
  function automatic void pass();
    checks_passed++;
  endfunction

  function automatic void fail(input string what);
    checks_failed++;
    fail_messages++;
    if (fail_messages <= FAIL_MESSAGE_LIMIT) $display("%0t FAIL %s", $time, what);
    if (fail_messages == FAIL_MESSAGE_LIMIT) $display("%0t further failures not shown", $time);
  endfunction

  function automatic void check(input bit ok, input string what);
    if (ok) pass();
    else fail(what);
  endfunction

  function automatic void check_eq(input longint got, input longint expected, input string what);
    if (got == expected) pass();
    else fail($sformatf("%s: got %0d, expected %0d", what, got, expected));
  endfunction

  function automatic bit all_passed();
    return (checks_failed == 0) && (checks_passed != 0);
  endfunction

  // a test with no passed check counts as failed
  task automatic finish();
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    if (!all_passed()) $fatal(1, "test failed");
    $finish;
  endtask

  // xorshift32, so every component draws its own reproducible sequence
  function automatic logic [31:0] rng_next(input logic [31:0] state);
    logic [31:0] s;
    s = (state == 32'd0) ? 32'h2545_F491 : state;
    s = s ^ (s << 13);
    s = s ^ (s >> 17);
    s = s ^ (s << 5);
    return s;
  endfunction

  function automatic bit rng_percent(input logic [31:0] state, input int unsigned percent);
    return (state % 100) < percent;
  endfunction

  // slot beat fields
  function automatic logic [63:0] set_lane(input logic [63:0] data, input int unsigned lane,
                                           input int unsigned count);
    logic [63:0] result;
    result = data;
    result[4*lane+:4] = 4'(count > 15 ? 15 : count);
    return result;
  endfunction

  function automatic int unsigned get_lane(input logic [63:0] data, input int unsigned lane);
    return int'(data[4*lane+:4]);
  endfunction

endpackage
