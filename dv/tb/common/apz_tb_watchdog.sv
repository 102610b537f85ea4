module apz_tb_watchdog #(
    parameter longint unsigned LIMIT = 64'd1_000_000
) (
    input logic i_clk
);
  import apz_tb_pkg::*;

  longint unsigned limit = LIMIT;
  longint unsigned cycles = 0;

  initial void'($value$plusargs("watchdog=%d", limit));

  function automatic void restart();
    cycles = 0;
  endfunction

  function automatic void set_limit(input longint unsigned value);
    limit = value;
  endfunction

  always @(posedge i_clk) begin
    cycles++;
    if (cycles >= limit) begin
      fail($sformatf("watchdog: no end after %0d cycles", limit));
      finish();
    end
  end

endmodule
