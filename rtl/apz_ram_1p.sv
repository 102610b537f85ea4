module apz_ram_1p #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 16,
    parameter int unsigned AW = $clog2(DEPTH)
) (
    input  logic             i_clk,
    input  logic             i_en,
    input  logic             i_we,
    input  logic [   AW-1:0] i_addr,
    input  logic [WIDTH-1:0] i_wdata,
    output logic [WIDTH-1:0] o_rdata
);

`ifdef APZ_ASAP7_MACROS
  // macro tiling for synthesis, flops at or below 4,096 bits
  if (apz_ram_pkg::fakeram_tiled(WIDTH, DEPTH)) begin : g_macros
    apz_ram_1p_tiled #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH),
        .AW   (AW)
    ) u_tiles (
        .i_clk  (i_clk),
        .i_en   (i_en),
        .i_we   (i_we),
        .i_addr (i_addr),
        .i_wdata(i_wdata),
        .o_rdata(o_rdata)
    );
  end else begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) mem_r[i_addr] <= i_wdata;
        else rdata_r <= mem_r[i_addr];
      end
    end

    assign o_rdata = rdata_r;
  end
`else
  // behavioral model, also the flop mapping below 4,096 bits
  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) mem_r[i_addr] <= i_wdata;
      else rdata_r <= mem_r[i_addr];
    end
  end

  assign o_rdata = rdata_r;
`endif

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) i_en |-> int'(i_addr) < DEPTH)
  else $error("apz_ram_1p: address %0d out of range", i_addr);
`endif

endmodule
