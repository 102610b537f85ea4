module apz_encoder_buffer
  import apz_pkg::*;
#(
    localparam int unsigned BANKS = ENC_BANKS,
    localparam int unsigned HALVES = 2,
    localparam int unsigned ROW_AW = ENC_ROW_AW,
    localparam int unsigned BIT_AW = ENC_BIT_AW,
    localparam int unsigned BANK_W = 1 << BIT_AW,
    localparam int unsigned BANK_ROWS = 1 << ROW_AW
) (
    input logic i_clk,
    input logic i_rst_n,

    // write side, one bit per bank a cycle
    output logic                           o_wr_free,
    input  logic                           i_wr_valid,
    input  logic   [BANKS-1:0][ROW_AW-1:0] i_wr_row,
    input  logic   [BANKS-1:0][BIT_AW-1:0] i_wr_bit,
    input  logic   [BANKS-1:0]             i_wr_data,
    input  logic                           i_commit,
    input  mode_e                          i_commit_mode,
    input  count_t                         i_commit_pulse,
    input  logic                           i_commit_len_err,

    // read side, one row of every bank a cycle
    output logic                            o_rd_full,
    output mode_e                           o_rd_mode,
    output count_t                          o_rd_pulse,
    output logic                            o_rd_len_err,
    input  logic                            i_rd_valid,
    input  logic   [ROW_AW-1:0]             i_rd_row,
    output logic   [ BANKS-1:0][BANK_W-1:0] o_rd_data,
    input  logic                            i_release
);

  // ownership, a full half belongs to the reader and an empty one to the writer
  logic   [HALVES-1:0]                        full_r;
  logic                                       wr_half_r;
  logic                                       rd_half_r;
  logic                                       rd_data_half_r;

  mode_e  [HALVES-1:0]                        mode_r;
  count_t [HALVES-1:0]                        pulse_r;
  logic   [HALVES-1:0]                        len_err_r;

  logic   [HALVES-1:0][BANKS-1:0][BANK_W-1:0] bank_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_r <= '0;
      wr_half_r <= 1'b0;
      rd_half_r <= 1'b0;
    end else begin
      if (i_commit) begin
        full_r[wr_half_r] <= 1'b1;
        wr_half_r <= !wr_half_r;
      end
      if (i_release) begin
        full_r[rd_half_r] <= 1'b0;
        rd_half_r <= !rd_half_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_commit) begin
      mode_r[wr_half_r] <= i_commit_mode;
      pulse_r[wr_half_r] <= i_commit_pulse;
      len_err_r[wr_half_r] <= i_commit_len_err;
    end
    if (i_rd_valid) rd_data_half_r <= rd_half_r;
  end

  always_comb begin
    o_wr_free = !full_r[wr_half_r];
    o_rd_full = full_r[rd_half_r];
    o_rd_mode = mode_r[rd_half_r];
    o_rd_pulse = pulse_r[rd_half_r];
    o_rd_len_err = len_err_r[rd_half_r];
    o_rd_data = bank_data[rd_data_half_r];
  end

  // banks
  for (genvar h = 0; h < HALVES; h++) begin : g_half
    for (genvar j = 0; j < BANKS; j++) begin : g_bank
      apz_ram_1r1w #(
          .WIDTH(BANK_W),
          .DEPTH(BANK_ROWS)
      ) u_ram (
          .i_clk  (i_clk),
          .i_re   (i_rst_n && i_rd_valid && (rd_half_r == 1'(h))),
          .i_raddr(i_rd_row),
          .o_rdata(bank_data[h][j]),
          .i_we   (i_rst_n && i_wr_valid && (wr_half_r == 1'(h))),
          .i_waddr(i_wr_row[j]),
          .i_wdata({BANK_W{i_wr_data[j]}}),
          .i_wmask(BANK_W'(1) << i_wr_bit[j])
      );
    end
  end

  // assertions
`ifndef SYNTHESIS
  if (!PARAMS_OK) begin : g_params
    $error("apz_encoder_buffer: build parameters out of range");
  end

  write_to_writer_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> !full_r[wr_half_r]);

  read_from_reader_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> full_r[rd_half_r]);

  commit_to_empty_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |-> !full_r[wr_half_r]);

  release_of_full_half :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release |-> full_r[rd_half_r]);

  halves_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wr_half_r == rd_half_r) == (full_r[0] == full_r[1]));

  read_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_valid |-> (i_rd_row < ROW_AW'((N_CODED / BANKS + BANK_W - 1) / BANK_W)));
`endif

endmodule
