module apz_ram_1r1w #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 16,
    parameter int unsigned AW = $clog2(DEPTH)
) (
    input  logic             i_clk,
    input  logic             i_re,
    input  logic [   AW-1:0] i_raddr,
    output logic [WIDTH-1:0] o_rdata,
    input  logic             i_we,
    input  logic [   AW-1:0] i_waddr,
    input  logic [WIDTH-1:0] i_wdata,
    input  logic [WIDTH-1:0] i_wmask
);

  // register-file tiling in every build, with a model of each macro in simulation, so that
  // the packing of several entries into one word is the one that is taped out
  if (apz_ram_pkg::regfile_tiled(WIDTH, DEPTH)) begin : g_macros
    apz_ram_1r1w_tiled #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH),
        .AW   (AW)
    ) u_tiles (
        .i_clk  (i_clk),
        .i_re   (i_re),
        .i_raddr(i_raddr),
        .o_rdata(o_rdata),
        .i_we   (i_we),
        .i_waddr(i_waddr),
        .i_wdata(i_wdata),
        .i_wmask(i_wmask)
    );
  end else begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_we) mem_r[i_waddr] <= (mem_r[i_waddr] & ~i_wmask) | (i_wdata & i_wmask);
    end

    always_ff @(posedge i_clk) begin
      if (i_re) rdata_r <= mem_r[i_raddr];
    end

    assign o_rdata = rdata_r;
  end

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) !(i_re && i_we && i_raddr == i_waddr))
  else $error("apz_ram_1r1w: read and write of address %0d in one cycle", i_raddr);

  assert property (@(posedge i_clk)
    (!i_re || int'(i_raddr) < DEPTH) && (!i_we || int'(i_waddr) < DEPTH))
  else $error("apz_ram_1r1w: address out of range");
`endif

endmodule
