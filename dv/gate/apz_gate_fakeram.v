module apz_gate_fakeram #(
    parameter BITS = 34,
    parameter WORD_DEPTH = 256,
    parameter ADDR_WIDTH = 8
) (
    input                       clk,
    input                       ce_in,
    input                       we_in,
    input      [ADDR_WIDTH-1:0] addr_in,
    input      [      BITS-1:0] wd_in,
    output reg [      BITS-1:0] rd_out
);

  reg [BITS-1:0] mem[0:WORD_DEPTH-1];
  integer i;

  // an unknown enable or write address may have written any word, so the whole array is lost
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= (^addr_in === 1'bx || addr_in >= WORD_DEPTH) ? {BITS{1'bx}} : mem[addr_in];
    end else begin
      rd_out <= {BITS{1'bx}};
    end

    if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx && addr_in < WORD_DEPTH) begin
        mem[addr_in] <= wd_in;
      end else begin
        for (i = 0; i < WORD_DEPTH; i = i + 1) mem[i] <= {BITS{1'bx}};
      end
    end
  end

endmodule
