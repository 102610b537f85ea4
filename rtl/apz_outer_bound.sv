module apz_outer_bound
  import apz_pkg::*;
  import apz_outer_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // pass
    input slot_id_t i_slot,
    input logic     i_first,

    // alpha at the segment starts, from the previous pass
    input  logic                  i_alpha_we,
    input  metric_t [N_OUTER-1:0] i_alpha_end,
    output metric_t [N_OUTER-1:0] o_alpha_init,

    // beta at the window starts, read one cycle ahead of its use
    input  logic                   i_beta_re,
    input  win_idx_t               i_beta_raddr,
    input  logic                   i_beta_we,
    input  win_idx_t               i_beta_waddr,
    input  metric_t  [N_OUTER-1:0] i_beta_end,
    input  logic                   i_seg_end,
    output metric_t  [N_OUTER-1:0] o_beta_init
);

  localparam int unsigned BETA_ROW_W = N_OUTER * $bits(metric_t);

  // alpha per slot, engine e takes the end of engine e - 1
  metric_t alpha_store_r[N_SLOT][1:N_OUTER-1];

  always_ff @(posedge i_clk) begin
    if (i_alpha_we) begin
      for (int e = 1; e < N_OUTER; e++) alpha_store_r[i_slot][e] <= i_alpha_end[e-1];
    end
  end

  always_comb begin
    o_alpha_init[0] = METRIC_KNOWN;
    for (int e = 1; e < N_OUTER; e++) begin
      o_alpha_init[e] = i_first ? METRIC_UNKNOWN : alpha_store_r[i_slot][e];
    end
  end

  // beta per slot and window
  metric_t [N_OUTER-1:0] window_beta;

  apz_ram_1r1w #(
      .WIDTH(BETA_ROW_W),
      .DEPTH(BND_DEPTH)
  ) u_window_beta (
      .i_clk  (i_clk),
      .i_re   (i_rst_n && i_beta_re),
      .i_raddr({i_slot, i_beta_raddr}),
      .o_rdata(window_beta),
      .i_we   (i_rst_n && i_beta_we),
      .i_waddr({i_slot, i_beta_waddr}),
      .i_wdata(i_beta_end),
      .i_wmask({BETA_ROW_W{1'b1}})
  );

  // beta at a segment end, from the first window of the next engine in this pass
  metric_t segment_beta_r[N_OUTER-1];

  always_ff @(posedge i_clk) begin
    if (i_beta_we && (i_beta_waddr == '0)) begin
      for (int e = 0; e < N_OUTER - 1; e++) segment_beta_r[e] <= i_beta_end[e+1];
    end
  end

  for (genvar e = 0; e < N_OUTER; e++) begin : g_beta_init
    metric_t segment_end;
    if (e == N_OUTER - 1) begin : g_trellis_end
      assign segment_end = METRIC_KNOWN;
    end else begin : g_next_engine
      assign segment_end = segment_beta_r[e];
    end
    assign o_beta_init[e] = i_seg_end ? segment_end : i_first ? METRIC_UNKNOWN : window_beta[e];
  end

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_beta_re && i_beta_we |-> i_beta_raddr != i_beta_waddr)
  else $error("outer boundary beta read and written at one window");
`endif

endmodule
