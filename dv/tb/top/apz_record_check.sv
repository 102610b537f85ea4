module apz_record_check
  import apz_pkg::*;
#(
    parameter int unsigned RING_IDX_W = 16
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_desc_take,
    input seq_t                  i_oldest,
    input logic [RING_IDX_W-1:0] i_ring_wr_idx,
    input logic [RING_IDX_W-1:0] i_cfg_ring_entries
);

  seq_t                  accepted_r;
  seq_t                  accepted_q;
  seq_t                  oldest_q;
  logic [RING_IDX_W-1:0] wr_idx_q;
  logic                  check_r;
  logic                  stepped_r;
  logic                  record;
  seq_t                  behind;

  // codewords accepted since the hard reset, counted here rather than taken from the job manager
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_r <= '0;
      check_r    <= 1'b0;
      stepped_r  <= 1'b0;
    end else begin
      if (i_desc_take) accepted_r <= accepted_r + 1'b1;
      check_r   <= 1'b1;
      stepped_r <= (i_cfg_ring_entries >= RING_IDX_W'(2));
    end
    accepted_q <= accepted_r;
    oldest_q   <= i_oldest;
    wr_idx_q   <= i_ring_wr_idx;
  end

  // a record moves the ring write index, which in a ring of two or more entries is always seen
  assign record = check_r && (i_ring_wr_idx != wr_idx_q);
  assign behind = accepted_q - oldest_q;

  // the oldest unreported number moves by one with every record and never otherwise
  a_record_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !check_r || !stepped_r || (i_oldest == oldest_q + seq_t'(record)))
  else $error("apz_record_check: oldest unreported %0d after %0d", i_oldest, oldest_q);

  // a record is written only for a codeword already accepted, so its number lies behind the count
  // of accepted codewords by less than half the number space
  a_record_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !record || ((behind != '0) && !behind[SEQ_W-1]))
  else $error("apz_record_check: record %0d with %0d accepted", oldest_q, accepted_q);

endmodule

bind apz_scppm apz_record_check #(
    .RING_IDX_W(apz_regs_pkg::RING_IDX_W)
) u_record_check (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_desc_take       (desc_take),
    .i_oldest          (oldest_unreported),
    .i_ring_wr_idx     (ring_wr_idx),
    .i_cfg_ring_entries(cfg_ring_entries)
);
