module apz_ram_1p_tiled
  import apz_ram_pkg::*;
#(
    parameter int unsigned WIDTH = 272,
    parameter int unsigned DEPTH = 945,
    parameter int unsigned AW = $clog2(DEPTH)
) (
    input  logic             i_clk,
    input  logic             i_en,
    input  logic             i_we,
    input  logic [   AW-1:0] i_addr,
    input  logic [WIDTH-1:0] i_wdata,
    output logic [WIDTH-1:0] o_rdata
);

  localparam int unsigned KIND = fakeram_kind(WIDTH, DEPTH);
  localparam int unsigned MACRO_DEPTH = FAKERAM_DEPTH[KIND];
  localparam int unsigned MACRO_WIDTH = FAKERAM_WIDTH[KIND];
  localparam int unsigned MACRO_AW = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = fakeram_rows(DEPTH, KIND);
  localparam int unsigned COLS = fakeram_cols(WIDTH, KIND);
  localparam int unsigned TILE_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned FULL_AW = MACRO_AW + TILE_W;
  localparam int unsigned LINE_W = COLS * MACRO_WIDTH;

  // address split
  logic [ FULL_AW-1:0] addr;
  logic [MACRO_AW-1:0] macro_addr;
  logic [  TILE_W-1:0] tile;
  logic [  LINE_W-1:0] line_wdata;

  assign addr       = FULL_AW'(i_addr);
  assign macro_addr = addr[MACRO_AW-1:0];
  assign tile       = addr[FULL_AW-1:MACRO_AW];
  assign line_wdata = LINE_W'(i_wdata);

  // tiles
  logic [ROWS-1:0][LINE_W-1:0] tile_rdata;

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic ce;
    assign ce = i_en && (tile == TILE_W'(r));

    for (genvar c = 0; c < COLS; c++) begin : g_col
      case (KIND)
        0: begin : g_64x21
          fakeram7_64x21 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (line_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
        1: begin : g_64x25
          fakeram7_64x25 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (line_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
        2: begin : g_64x28
          fakeram7_64x28 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (line_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
        3: begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (line_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
        4: begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (line_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
        5: begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (line_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
        6: begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (line_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
        7: begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (line_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
        default:
        begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (i_clk),
              .ce_in  (ce),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (line_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (tile_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      endcase
    end
  end

  // read select and hold
  // the last read word is held in flops to match the behavioral model, because the macros
  // leave their outputs undefined after a cycle without a read, and rd_r needs no reset
  // because it only chooses between two words that are unknown until the first read
  logic              rd_r;
  logic [TILE_W-1:0] tile_r;
  logic [ WIDTH-1:0] hold_r;
  logic [ WIDTH-1:0] rdata;

  always_ff @(posedge i_clk) begin
    rd_r <= i_en && !i_we;
    if (i_en && !i_we) tile_r <= tile;
    if (rd_r) hold_r <= rdata;
  end

  always_comb begin
    rdata = tile_rdata[0][WIDTH-1:0];
    for (int r = 1; r < ROWS; r++) begin
      if (tile_r == TILE_W'(r)) rdata = tile_rdata[r][WIDTH-1:0];
    end
  end

  assign o_rdata = rd_r ? rdata : hold_r;

  // assertions
  if (AW > FULL_AW) begin : g_aw_check
    $error("apz_ram_1p_tiled: address wider than the tiling");
  end

endmodule
