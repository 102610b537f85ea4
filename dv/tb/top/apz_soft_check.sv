module apz_soft_check #(
    parameter int unsigned SLAVE_WAIT = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // sizes of the dma and the job manager, from their own parameters
    input int unsigned i_w_ahead,
    input int unsigned i_max_burst,
    input int unsigned i_dp_rst_cycles,

    input logic i_soft_busy,
    input logic i_awvalid,
    input logic i_awready,
    input logic i_wvalid,
    input logic i_wready
);

  localparam int unsigned COUNT_W = 12;

  int unsigned soft_limit;
  int unsigned soft_fair;

  assign soft_limit = apz_soft_bound_pkg::soft_limit(i_w_ahead, i_max_burst, i_dp_rst_cycles);
  assign soft_fair = apz_soft_bound_pkg::soft_fair(
      i_w_ahead, i_max_burst, i_dp_rst_cycles, SLAVE_WAIT
  );

  logic               stall;
  logic               late;
  logic [COUNT_W-1:0] work_r;
  logic [COUNT_W-1:0] total_r;
  logic [        3:0] aw_wait_r;
  logic [        3:0] w_wait_r;
  logic               fair_r;
  logic               busy_q;

  assign stall = (i_awvalid && !i_awready) || (i_wvalid && !i_wready);
  assign late = (i_awvalid && !i_awready && aw_wait_r >= 4'(SLAVE_WAIT)) ||
      (i_wvalid && !i_wready && w_wait_r >= 4'(SLAVE_WAIT));

  // cycles of the soft reset: all of them, and those in which the slave stalls neither channel
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_soft_busy) begin
      work_r  <= '0;
      total_r <= '0;
    end else begin
      if (!stall && work_r != '1) work_r <= work_r + 1'b1;
      if (total_r != '1) total_r <= total_r + 1'b1;
    end
  end

  // cycles an offered address or beat has waited, and whether the slave kept within SLAVE_WAIT
  // during this soft reset, counting a wait that began before it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_wait_r <= '0;
      w_wait_r  <= '0;
      fair_r    <= 1'b1;
      busy_q    <= 1'b0;
    end else begin
      aw_wait_r <= (i_awvalid && !i_awready) ? aw_wait_r + 4'(aw_wait_r != '1) : '0;
      w_wait_r  <= (i_wvalid && !i_wready) ? w_wait_r + 4'(w_wait_r != '1) : '0;
      fair_r    <= !i_soft_busy || (fair_r && !late);
      busy_q    <= i_soft_busy;
    end
  end

  a_soft_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(work_r) <= soft_limit)
  else $error("apz_soft_check: soft reset past %0d unstalled cycles", soft_limit);

  // checked only while the slave has answered within SLAVE_WAIT cycles
  a_soft_fair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !fair_r || (int'(total_r) <= soft_fair))
  else $error("apz_soft_check: soft reset past %0d cycles with a fair slave", soft_fair);

  // soft resets seen, so that a run shows whether the fair bound was exercised
  int unsigned ended;
  int unsigned ended_fair;
  int unsigned longest_work;
  int unsigned longest_fair;

  initial begin
    ended = 0;
    ended_fair = 0;
    longest_work = 0;
    longest_fair = 0;
  end

  always @(posedge i_clk) begin
    if (i_rst_n && busy_q && !i_soft_busy) begin
      ended <= ended + 1;
      if (int'(work_r) > longest_work) longest_work <= work_r;
      if (fair_r) begin
        ended_fair <= ended_fair + 1;
        if (int'(total_r) > longest_fair) longest_fair <= total_r;
      end
    end
  end

  final begin
    if (ended != 0) begin
      $display("soft resets: %0d, longest %0d unstalled cycles (bound %0d)", ended, longest_work,
               soft_limit);
      $display("soft resets with the slave within %0d cycles: %0d, longest %0d cycles (bound %0d)",
               SLAVE_WAIT, ended_fair, longest_fair, soft_fair);
    end
  end

endmodule

bind apz_scppm apz_soft_check u_soft_check (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_w_ahead      (u_dma.W_AHEAD),
    .i_max_burst    (u_dma.MAX_BURST),
    .i_dp_rst_cycles(u_jobmgr.DP_RST_CYCLES),
    .i_soft_busy    (job_status.soft_busy),
    .i_awvalid      (o_m_awvalid),
    .i_awready      (i_m_awready),
    .i_wvalid       (o_m_wvalid),
    .i_wready       (i_m_wready)
);
