module apz_live_check
  import apz_pkg::*;
#(
    parameter int unsigned RING_IDX_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // sizes of the units, from their own parameters
    input int unsigned i_n_ctx,
    input int unsigned i_frame_beats,
    input int unsigned i_status_beats,
    input int unsigned i_max_burst,

    // acceptance, offers and records
    input logic  i_desc_take,
    input iter_t i_iter_limit,
    input logic  i_rdy_valid,
    input logic  i_rdy_ready,
    input seq_t  i_oldest,

    // neighbours of the record path
    input logic                  i_in_busy,
    input logic                  i_out_busy,
    input logic                  i_dec_idle,
    input logic [RING_IDX_W-1:0] i_ring_rd_idx,
    input logic [RING_IDX_W-1:0] i_ring_wr_idx,
    input logic                  i_awvalid,
    input logic                  i_awready,
    input logic                  i_wvalid,
    input logic                  i_wready,
    input logic                  i_wlast,
    input logic                  i_bvalid,

    // conditions outside the bound
    input logic i_enable,
    input logic i_soft_busy,
    input logic i_halted
);

  // cycle of acceptance of every unreported codeword, oldest first
  longint unsigned                  cycle_r;
  longint unsigned                  taken           [$];
  seq_t                             oldest_q;
  int unsigned                      front_r;
  int unsigned                      due_r;
  logic                             clean_r;

  // records checked against the bounds, and how close they came
  int unsigned                      checked = 0;
  longint unsigned                  longest = 0;
  longint unsigned                  longest_gap = 0;

  // longest wait seen of every neighbour, each as in the record proof
  int unsigned                      pass_run_r      [2];
  int unsigned                      crc_run_r;
  int unsigned                      front_run_r;
  int unsigned                      ring_run_r;
  int unsigned                      aw_run_r;
  int unsigned                      w_run_r;
  int unsigned                      b_run_r;
  int unsigned                      pass_max;
  int unsigned                      crc_wait;
  int unsigned                      front_wait;
  int unsigned                      ring_wait;
  int unsigned                      slave_wait;
  int unsigned                      resp_wait;
  int unsigned                      iter_max;
  longint unsigned                  gap_r;
  logic                             out_busy_q;
  logic            [RING_IDX_W-1:0] rd_idx_q;
  logic            [RING_IDX_W-1:0] wr_idx_q;

  function automatic int unsigned most(input int unsigned a, input int unsigned b);
    return (a > b) ? a : b;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r <= 0;
      taken.delete();
      front_r     <= 0;
      due_r       <= 0;
      pass_run_r  <= '{0, 0};
      crc_run_r   <= 0;
      front_run_r <= 0;
      ring_run_r  <= 0;
      aw_run_r    <= 0;
      w_run_r     <= 0;
      b_run_r     <= 0;
      pass_max    <= 0;
      crc_wait    <= 0;
      front_wait  <= 0;
      ring_wait   <= 0;
      slave_wait  <= 0;
      resp_wait   <= 0;
      iter_max    <= 0;
      gap_r       <= 0;
      out_busy_q  <= 1'b0;
      clean_r     <= 1'b0;
    end else begin
      logic empty_before;
      empty_before = (taken.size() == 0);
      cycle_r <= cycle_r + 1;

      // records move the oldest unreported number, one at a time. The statistics are taken here,
      // before the pop, because a block at the same edge could see the queue either way.
      if (i_oldest != oldest_q && taken.size() != 0) begin
        if (clean_r) begin
          checked <= checked + 1;
          if (cycle_r - taken[0] > longest) longest <= cycle_r - taken[0];
          if (gap_r > longest_gap) longest_gap <= gap_r;
        end
        void'(taken.pop_front());
      end
      if (i_desc_take) taken.push_back(cycle_r);
      if (i_desc_take && int'(i_iter_limit) > iter_max) iter_max <= int'(i_iter_limit);
      gap_r <= (i_oldest != oldest_q || taken.size() == 0) ? 0 : gap_r + 1;
      front_r <= front_r + 32'(i_desc_take) - 32'(i_rdy_valid && i_rdy_ready);
      due_r <= due_r + 32'(i_wvalid && i_wready && i_wlast) - 32'(i_bvalid);

      // neighbour waits
      pass_run_r[0] <= i_in_busy ? pass_run_r[0] + 1 : 0;
      pass_run_r[1] <= i_out_busy ? pass_run_r[1] + 1 : 0;
      crc_run_r <= (out_busy_q || i_out_busy || i_dec_idle) ? 0 : crc_run_r + 1;
      front_run_r <= (front_r != 0 && !i_rdy_valid) ? front_run_r + 1 : 0;
      ring_run_r <= (rd_idx_q != wr_idx_q && i_ring_rd_idx == rd_idx_q) ? ring_run_r + 1 : 0;
      aw_run_r <= (i_awvalid && !i_awready) ? aw_run_r + 1 : 0;
      w_run_r <= (i_wvalid && !i_wready) ? w_run_r + 1 : 0;
      b_run_r <= (due_r != 0 && !i_bvalid) ? b_run_r + 1 : 0;
      pass_max <= most(pass_max, most(pass_run_r[0], pass_run_r[1]));
      crc_wait <= most(crc_wait, crc_run_r);
      front_wait <= most(front_wait, front_run_r);
      ring_wait <= most(ring_wait, ring_run_r);
      slave_wait <= most(slave_wait, most(aw_run_r, w_run_r));
      resp_wait <= most(resp_wait, b_run_r);
      out_busy_q <= i_out_busy;

      // the bound holds from an empty pipeline on, while the ring is enabled and neither a soft
      // reset nor an error halt takes records out of the normal path. A pipeline empty before or
      // after this edge counts, so that a codeword taken at the edge is checked from its take.
      if (!i_enable || i_soft_busy || i_halted) clean_r <= 1'b0;
      else if (empty_before || taken.size() == 0) clean_r <= 1'b1;
    end
    oldest_q <= i_oldest;
    rd_idx_q <= i_ring_rd_idx;
    wr_idx_q <= i_ring_wr_idx;
  end

  int unsigned record;
  int unsigned gap;
  int unsigned bound;
  longint unsigned age;

  assign record = apz_live_bound_pkg::record_limit(
      i_frame_beats, i_status_beats, i_max_burst, DEC_RD_LAT, slave_wait, resp_wait, ring_wait
  );
  assign gap = apz_live_bound_pkg::gap_limit(
      record, i_n_ctx, iter_max, pass_max, crc_wait, front_wait
  );
  // a record can have ahead of it the accepted codewords waiting for the decoder, sync-lost ones
  // included, which are not bounded by the channel buffers
  localparam int unsigned FRONT_WAIT_MAX = 4;

  assign bound = apz_live_bound_pkg::age_limit(FRONT_WAIT_MAX + i_n_ctx + 1, gap);
  assign age = (taken.size() == 0) ? 0 : cycle_r - taken[0];

  // a record follows the previous one, or the first acceptance into an empty pipeline, within gap
  a_record_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !clean_r || (gap_r < longint'(gap)))
  else $error("apz_live_check: no record for %0d cycles, bound %0d", gap_r, gap);

  a_record_age :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !clean_r || (age < longint'(bound)))
  else $error("apz_live_check: codeword unreported for %0d cycles, bound %0d", age, bound);

  // a record in the last cycle of the run is counted here, because the edge that would take it
  // never comes. Codewords still without a record were checked up to the end and are listed apart.
  final begin
    int unsigned     records;
    int unsigned     waiting;
    longint unsigned age_most;
    longint unsigned gap_most;
    records  = checked;
    waiting  = 0;
    age_most = longest;
    gap_most = longest_gap;
    if (i_rst_n && clean_r && taken.size() != 0) begin
      waiting = taken.size();
      if (i_oldest != oldest_q) begin
        records++;
        waiting--;
        if (age > age_most) age_most = age;
        if (gap_r > gap_most) gap_most = gap_r;
      end
    end
    if (records != 0) begin
      $display("records within the age bound: %0d, longest %0d cycles (bound %0d)", records,
               age_most, bound);
      $display("longest gap between records: %0d cycles (bound %0d)", gap_most, gap);
    end
    if (waiting != 0) begin
      int              first;
      longint unsigned first_waiting;
      first = int'(records - checked);
      first_waiting = taken[first];
      $display("codewords without a record at the end: %0d, the oldest taken %0d cycles before",
               waiting, cycle_r - first_waiting);
    end
  end

endmodule

bind apz_scppm apz_live_check #(
    .RING_IDX_W(apz_regs_pkg::RING_IDX_W)
) u_live_check (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_n_ctx       (u_iterctl.N_CTX),
    .i_frame_beats (DEC_WORDS),
    .i_status_beats(DMA_STATUS_BEATS),
    .i_max_burst   (u_dma.MAX_BURST),
    .i_desc_take   (desc_take),
    .i_iter_limit  (desc.iter_limit),
    .i_rdy_valid   (rdy_valid),
    .i_rdy_ready   (rdy_ready),
    .i_oldest      (oldest_unreported),
    .i_in_busy     (in_busy),
    .i_out_busy    (out_busy),
    .i_dec_idle    (u_iterctl.dec_idle),
    .i_ring_rd_idx (cfg_ring_rd_idx),
    .i_ring_wr_idx (ring_wr_idx),
    .i_awvalid     (o_m_awvalid),
    .i_awready     (i_m_awready),
    .i_wvalid      (o_m_wvalid),
    .i_wready      (i_m_wready),
    .i_wlast       (o_m_wlast),
    .i_bvalid      (i_m_bvalid),
    .i_enable      (cfg_enable),
    .i_soft_busy   (job_status.soft_busy),
    .i_halted      (halted)
);
