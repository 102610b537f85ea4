module apz_gate_fakeregfile #(
    parameter BITS = 64,
    parameter WORD_DEPTH = 64,
    parameter ADDR_WIDTH = 6
) (
    input                       rclk,
    input                       wclk,
    input                       ren_in,
    input                       wen_in,
    input      [ADDR_WIDTH-1:0] raddr_in,
    input      [ADDR_WIDTH-1:0] waddr_in,
    input      [      BITS-1:0] wdata_in,
    input      [      BITS-1:0] wmask_in,
    output reg [      BITS-1:0] rdata_out
);

  reg [BITS-1:0] mem[0:WORD_DEPTH-1];
  integer i;

  // read of the word written in the same cycle is undefined
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx && raddr_in < WORD_DEPTH
        && !(wen_in !== 1'b0 && (^waddr_in === 1'bx || waddr_in == raddr_in))) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= {BITS{1'bx}};
    end
  end

  // an unknown enable or write address may have written any word, so the whole array is lost
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx && waddr_in < WORD_DEPTH) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (i = 0; i < WORD_DEPTH; i = i + 1) mem[i] <= {BITS{1'bx}};
    end
  end

endmodule
