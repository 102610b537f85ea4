module apz_inner_bstore
  import apz_pkg::*;
  import apz_inner_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input mode_e i_mode,

    // beta at window starts, one entry per segment and window, data on the next cycle
    input  logic                    i_beta_rd,
    input  slot_id_t                i_beta_rd_slot,
    input  logic                    i_beta_rd_next,
    input  win_idx_t                i_beta_rd_win,
    output sm_t      [MAX_SEGS-1:0] o_beta,
    input  logic                    i_beta_wr,
    input  slot_id_t                i_beta_wr_slot,
    input  win_idx_t                i_beta_wr_win,
    input  sm_t      [MAX_SEGS-1:0] i_beta_wr_data,

    // alpha at segment starts, entry t written from the end of segment t - 1
    input  slot_id_t                i_alpha_rd_slot,
    output sm_t      [MAX_SEGS-1:0] o_alpha,
    input  logic                    i_alpha_wr,
    input  slot_id_t                i_alpha_wr_slot,
    input  sm_t      [MAX_SEGS-1:0] i_alpha_wr_data
);

  sm_t  [MAX_SEGS-1:0] bank_data;
  logic                next_r;

  for (genvar t = 0; t < MAX_SEGS; t++) begin : g_bank
    localparam int unsigned WINDOWS = bank_windows(t);
    localparam int unsigned DEPTH = N_SLOT * WINDOWS;
    localparam int unsigned AW = $clog2(DEPTH);

    logic [AW-1:0] raddr;
    logic [AW-1:0] waddr;
    logic          active;

    always_comb begin
      active = seg_active(i_mode, t);
      raddr  = AW'(i_beta_rd_slot) * AW'(WINDOWS) + AW'(i_beta_rd_win);
      waddr  = AW'(i_beta_wr_slot) * AW'(WINDOWS) + AW'(i_beta_wr_win);
    end

    apz_ram_1r1w #(
        .WIDTH(SM_W),
        .DEPTH(DEPTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_re   (i_rst_n && i_beta_rd && active),
        .i_raddr(raddr),
        .o_rdata(bank_data[t]),
        .i_we   (i_rst_n && i_beta_wr && active),
        .i_waddr(waddr),
        .i_wdata(i_beta_wr_data[t]),
        .i_wmask({SM_W{1'b1}})
    );
  end

  // a segment end reads the first entry of the next segment's bank
  always_ff @(posedge i_clk) begin
    if (i_beta_rd) next_r <= i_beta_rd_next;
  end

  always_comb begin
    for (int t = 0; t < MAX_SEGS; t++) begin
      o_beta[t] = bank_data[t];
      if (next_r) o_beta[t] = (t + 1 < MAX_SEGS) ? bank_data[(t+1)%MAX_SEGS] : '0;
    end
  end

  // segment 0 starts the trellis, so it has no entry
  sm_t [N_SLOT-1:0][MAX_SEGS-1:1] alpha_r;

  always_ff @(posedge i_clk) begin
    if (i_alpha_wr) begin
      for (int t = 1; t < MAX_SEGS; t++) begin
        if (seg_active(i_mode, t)) alpha_r[i_alpha_wr_slot][t] <= i_alpha_wr_data[t-1];
      end
    end
  end

  always_comb begin
    o_alpha[0] = '0;
    for (int t = 1; t < MAX_SEGS; t++) o_alpha[t] = alpha_r[i_alpha_rd_slot][t];
  end

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beta_rd |-> int'(i_beta_rd_win) < WINDOWS_M64);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beta_wr |-> int'(i_beta_wr_win) <= int'(last_window(
      i_mode
  )));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beta_rd && !i_beta_rd_next |-> int'(i_beta_rd_win) <= int'(last_window(
      i_mode
  )));
`endif

endmodule
