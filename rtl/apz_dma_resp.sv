module apz_dma_resp
  import apz_pkg::*;
#(
    parameter int unsigned OWED_W   = 5,
    parameter int unsigned OWED_MAX = 8
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_dp_rst_n,
    input logic [31:0] i_cfg_bresp_timeout,

    // address and data handshakes
    input logic i_aw_done,
    input logic i_wlast_done,

    // write response channel
    input  logic       i_m_bvalid,
    output logic       o_m_bready,
    input  logic [1:0] i_m_bresp,
    // ids are not checked, every burst uses one id
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [3:0] i_m_bid,
    /* verilator lint_on UNUSEDSIGNAL */

    // responses passed on to the datapath, stale ones removed
    output logic              o_resp_valid,
    output logic              o_resp_err,
    output logic              o_resp_live,
    output logic              o_resp_live_err,
    output logic [OWED_W-1:0] o_owed,
    output logic              o_timed_out,
    output logic              o_ev_timeout
);

  localparam logic [1:0] RESP_OKAY = 2'b00;

  logic                          b_done;
  logic [            OWED_W-1:0] owed_r;
  logic [            OWED_W-1:0] owed_nxt;
  logic [            OWED_W-1:0] due_r;
  logic [            OWED_W-1:0] due_nxt;
  logic [            OWED_W-1:0] stale_r;
  logic [            OWED_W-1:0] stale_nxt;
  logic [            OWED_W-1:0] older_r;
  logic [            OWED_W-1:0] older_nxt;
  logic                          live;
  logic                          resp_live_r;
  logic                          resp_live_err_r;
  logic                          resp_dp_run_r;
  logic                          deadline_ready;
  logic [$clog2(OWED_MAX+1)-1:0] deadline_count;
  logic                          timed_out_r;
  logic                          timeout_hit;
  logic                          ev_timeout_r;

  // bready follows the hard reset alone, so it stays high through a soft reset and is high in
  // the first cycle after a hard reset
  assign o_m_bready = i_rst_n;
  assign b_done = i_m_bvalid && i_rst_n;

  // outstanding and due responses
  always_comb begin
    owed_nxt = owed_r;
    if (i_aw_done && !b_done) owed_nxt = owed_r + 1'b1;
    else if (!i_aw_done && b_done) owed_nxt = owed_r - 1'b1;

    due_nxt = due_r;
    if (i_wlast_done && !b_done) due_nxt = due_r + 1'b1;
    else if (!i_wlast_done && b_done) due_nxt = due_r - 1'b1;
  end

  // responses owed while the datapath is in reset belong to bursts of the old epoch and are
  // counted off as they arrive, to keep them from completing a later frame
  always_comb begin
    stale_nxt = stale_r;
    if (!i_dp_rst_n) stale_nxt = owed_nxt;
    else if (b_done && (stale_r != '0)) stale_nxt = stale_r - 1'b1;
  end

  // a response that returns while the datapath is in reset still counts for its record, so the
  // bursts of earlier resets are told apart by their own count, which the reset does not reload
  always_comb begin
    older_nxt = stale_nxt;
    if (!i_dp_rst_n) begin
      older_nxt = older_r;
      if (b_done && (older_r != '0)) older_nxt = older_r - 1'b1;
    end
  end

  assign live = b_done && (i_dp_rst_n ? (stale_r == '0) : (older_r == '0));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
      due_r <= '0;
      stale_r <= '0;
      older_r <= '0;
      resp_live_r <= 1'b0;
      resp_live_err_r <= 1'b0;
      resp_dp_run_r <= 1'b0;
    end else begin
      owed_r <= owed_nxt;
      due_r <= due_nxt;
      stale_r <= stale_nxt;
      older_r <= older_nxt;
      resp_live_r <= live;
      resp_live_err_r <= live && (i_m_bresp != RESP_OKAY);
      resp_dp_run_r <= i_dp_rst_n;
    end
  end

  // a live response that arrives with the datapath out of reset is one the datapath takes, so
  // the datapath pair is the live pair gated by the datapath reset of the arrival cycle
  assign o_resp_valid = resp_live_r && resp_dp_run_r;
  assign o_resp_err = resp_live_err_r && resp_dp_run_r;
  assign o_resp_live = resp_live_r;
  assign o_resp_live_err = resp_live_err_r;
  assign o_owed = owed_r;

  // response deadlines, oldest first
  logic          [DMA_TIME_W-1:0] cycle_r;
  logic          [DMA_TIME_W-1:0] overdue_by;
  dma_deadline_t                  deadline_in;
  dma_deadline_t                  deadline;
  logic                           deadline_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cycle_r <= '0;
    else cycle_r <= cycle_r + 1'b1;
  end

  // the head is tested for a passed deadline, with one more time bit than the limit to keep the
  // sign of the difference, because a shorter limit written later can queue a passed deadline
  // behind a longer one
  assign deadline_in.checked = (i_cfg_bresp_timeout != '0);
  assign deadline_in.cycle   = cycle_r + DMA_TIME_W'(i_cfg_bresp_timeout);

  apz_fifo #(
      .WIDTH($bits(dma_deadline_t)),
      .DEPTH(OWED_MAX)
  ) u_deadline (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_wlast_done),
      .o_ready(deadline_ready),
      .i_data (deadline_in),
      .o_valid(deadline_valid),
      .i_ready(b_done),
      .o_data (deadline),
      .o_count(deadline_count)
  );

  assign overdue_by = cycle_r - deadline.cycle;
  assign timeout_hit = (i_cfg_bresp_timeout != '0) && deadline_valid && deadline.checked &&
      !b_done && !overdue_by[DMA_TIME_W-1] && !timed_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timed_out_r  <= 1'b0;
      ev_timeout_r <= 1'b0;
    end else begin
      timed_out_r  <= timed_out_r || timeout_hit;
      ev_timeout_r <= timeout_hit;
    end
  end

  assign o_timed_out  = timed_out_r;
  assign o_ev_timeout = ev_timeout_r;

`ifndef SYNTHESIS
  a_owed_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !b_done || (owed_r != '0) || i_aw_done)
  else $error("apz_dma_resp: write response without an accepted address");

  a_due_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !b_done || (due_r != '0))
  else $error("apz_dma_resp: write response before the last data beat");

  a_owed_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owed_r <= OWED_W'(OWED_MAX))
  else $error("apz_dma_resp: more bursts outstanding than allowed");

  a_deadline_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_wlast_done || deadline_ready)
  else $error("apz_dma_resp: more responses due than bursts allowed");

  a_deadline_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) OWED_W'(deadline_count) == due_r)
  else $error("apz_dma_resp: deadline queue out of step with the due count");

  a_count_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (due_r <= owed_r) && (stale_r <= owed_r))
  else $error("apz_dma_resp: response counts out of order");

  a_older_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) older_r <= owed_r)
  else $error("apz_dma_resp: earlier-reset responses above the owed count");

  a_resp_epoch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_resp_valid == $past(
      b_done && i_dp_rst_n && (stale_r == '0)
  ))
  else $error("apz_dma_resp: response passed to the datapath outside its own epoch");
`endif

endmodule
