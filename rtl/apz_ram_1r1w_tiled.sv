module apz_ram_1r1w_tiled
  import apz_ram_pkg::*;
#(
    parameter int unsigned WIDTH = 12,
    parameter int unsigned DEPTH = 945,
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

  localparam int unsigned KIND = regfile_kind(WIDTH, DEPTH);
  localparam int unsigned MACRO_DEPTH = REGFILE_DEPTH[KIND];
  localparam int unsigned MACRO_WIDTH = REGFILE_WIDTH[KIND];
  localparam int unsigned MACRO_AW = $clog2(MACRO_DEPTH);
  localparam int unsigned PACK = regfile_pack(WIDTH, KIND);
  localparam int unsigned LANE_BITS = $clog2(PACK);
  localparam int unsigned LANE_W = (PACK > 1) ? LANE_BITS : 1;
  localparam int unsigned ROWS = regfile_rows(WIDTH, DEPTH, KIND);
  localparam int unsigned COLS = regfile_cols(WIDTH, KIND);
  localparam int unsigned TILE_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned FULL_AW = LANE_BITS + MACRO_AW + TILE_W;
  localparam int unsigned LINE_W = COLS * MACRO_WIDTH;

  // address split: entries of one macro word sit in its low address bits
  logic [ FULL_AW-1:0] raddr;
  logic [ FULL_AW-1:0] waddr;
  logic [  LANE_W-1:0] rd_lane;
  logic [  LANE_W-1:0] wr_lane;
  logic [MACRO_AW-1:0] rd_macro_addr;
  logic [MACRO_AW-1:0] wr_macro_addr;
  logic [  TILE_W-1:0] rd_tile;
  logic [  TILE_W-1:0] wr_tile;

  always_comb begin
    raddr         = FULL_AW'(i_raddr);
    waddr         = FULL_AW'(i_waddr);
    rd_lane       = LANE_W'(raddr & FULL_AW'(PACK - 1));
    wr_lane       = LANE_W'(waddr & FULL_AW'(PACK - 1));
    rd_macro_addr = MACRO_AW'(raddr >> LANE_BITS);
    wr_macro_addr = MACRO_AW'(waddr >> LANE_BITS);
    rd_tile       = TILE_W'(raddr >> (LANE_BITS + MACRO_AW));
    wr_tile       = TILE_W'(waddr >> (LANE_BITS + MACRO_AW));
  end

  // write data in every lane, mask on the addressed one
  logic [LINE_W-1:0] line_wdata;
  logic [LINE_W-1:0] line_wmask;

  always_comb begin
    line_wdata = '0;
    line_wmask = '0;
    for (int p = 0; p < PACK; p++) begin
      line_wdata[p*WIDTH+:WIDTH] = i_wdata;
      if (wr_lane == LANE_W'(p)) line_wmask[p*WIDTH+:WIDTH] = i_wmask;
    end
  end

  // tiles
  logic [ROWS-1:0][LINE_W-1:0] tile_rdata;

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic              ren;
    logic              wen;
    logic [LINE_W-1:0] row_wmask;
    assign ren = i_re && (rd_tile == TILE_W'(r));
    assign wen = i_we && (wr_tile == TILE_W'(r));

    // each row takes its own copy of the mask, which splits the load of the late mask nets
    assign row_wmask = (wr_tile == TILE_W'(r)) ? line_wmask : '0;

    for (genvar c = 0; c < COLS; c++) begin : g_col
`ifdef APZ_ASAP7_MACROS
      case (KIND)
        0: begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (ren),
              .wen_in   (wen),
              .raddr_in (rd_macro_addr),
              .waddr_in (wr_macro_addr),
              .wdata_in (line_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (row_wmask[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rdata_out(tile_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
        1: begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (ren),
              .wen_in   (wen),
              .raddr_in (rd_macro_addr),
              .waddr_in (wr_macro_addr),
              .wdata_in (line_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (row_wmask[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rdata_out(tile_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
        default:
        begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (ren),
              .wen_in   (wen),
              .raddr_in (rd_macro_addr),
              .waddr_in (wr_macro_addr),
              .wdata_in (line_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (row_wmask[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rdata_out(tile_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      endcase
`else
      // macro model
      logic [MACRO_WIDTH-1:0] mem_r   [MACRO_DEPTH];
      logic [MACRO_WIDTH-1:0] rdata_r;
      logic [MACRO_WIDTH-1:0] mask;

      assign mask = row_wmask[c*MACRO_WIDTH+:MACRO_WIDTH];

      always_ff @(posedge i_clk) begin
        if (wen) begin
          mem_r[wr_macro_addr] <= (mem_r[wr_macro_addr] & ~mask) |
              (line_wdata[c*MACRO_WIDTH+:MACRO_WIDTH] & mask);
        end
        if (ren) rdata_r <= mem_r[rd_macro_addr];
`ifndef SYNTHESIS
        // a read of the word being written, and the output after a cycle without a read, are
        // unknown in the macro
        if (!ren || (wen && rd_macro_addr == wr_macro_addr)) rdata_r <= 'x;
`endif
      end

      assign tile_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = rdata_r;
`endif
    end
  end

  // read select and hold
  // the last read word is held in flops to match the behavioral model, because the macros
  // leave their outputs undefined after a cycle without a read, and rd_r needs no reset
  // because it only chooses between two words that are unknown until the first read
  logic              rd_r;
  logic [TILE_W-1:0] tile_r;
  logic [LANE_W-1:0] lane_r;
  logic [ WIDTH-1:0] hold_r;
  logic [LINE_W-1:0] line_rdata;
  logic [ WIDTH-1:0] rdata;

  always_ff @(posedge i_clk) begin
    rd_r <= i_re;
    if (i_re) begin
      tile_r <= rd_tile;
      lane_r <= rd_lane;
    end
    if (rd_r) hold_r <= rdata;
  end

  always_comb begin
    line_rdata = tile_rdata[0];
    for (int r = 1; r < ROWS; r++) begin
      if (tile_r == TILE_W'(r)) line_rdata = tile_rdata[r];
    end
    rdata = line_rdata[WIDTH-1:0];
    for (int p = 1; p < PACK; p++) begin
      if (lane_r == LANE_W'(p)) rdata = line_rdata[p*WIDTH+:WIDTH];
    end
  end

  assign o_rdata = rd_r ? rdata : hold_r;

  // assertions
  if (AW > FULL_AW) begin : g_aw_check
    $error("apz_ram_1r1w_tiled: address wider than the tiling");
  end

`ifndef SYNTHESIS
  a_word_collision :
  assert property (@(posedge i_clk) !(i_re && i_we && rd_tile == wr_tile &&
                                      rd_macro_addr == wr_macro_addr))
  else
    $error(
        "apz_ram_1r1w_tiled: read of address %0d while address %0d of its word is written",
        i_raddr,
        i_waddr
    );
`endif

endmodule
