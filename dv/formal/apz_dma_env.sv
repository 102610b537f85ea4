module apz_dma_env
  import apz_regs_pkg::*;
#(
    parameter int unsigned OUT_W = 5
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_started,

    // software ring reads
    input logic [RING_IDX_W-1:0] i_cfg_ring_entries,
    input logic [RING_IDX_W-1:0] i_cfg_ring_rd_idx,
    input logic [RING_IDX_W-1:0] i_ring_wr_idx,

    // axi write channels
    input logic i_m_awvalid,
    input logic i_m_awready,
    input logic i_m_wvalid,
    input logic i_m_wready,
    input logic i_m_wlast,
    input logic i_m_bvalid,
    input logic i_m_bready,

    // write responses the slave still owes, after the address and after the last beat
    output logic [OUT_W-1:0] o_aw_open,
    output logic [OUT_W-1:0] o_w_open
);

  // previous-cycle ring values
  logic [RING_IDX_W-1:0] entries_q;
  logic [RING_IDX_W-1:0] rd_idx_q;
  logic [RING_IDX_W-1:0] wr_idx_q;
  logic [RING_IDX_W-1:0] rd_idx_next;

  always_ff @(posedge i_clk) begin
    entries_q <= i_cfg_ring_entries;
    rd_idx_q  <= i_cfg_ring_rd_idx;
    wr_idx_q  <= i_ring_wr_idx;
  end

  assign rd_idx_next = (rd_idx_q + 1'b1 >= i_cfg_ring_entries) ? '0 : rd_idx_q + 1'b1;

  // responses owed
  logic [OUT_W-1:0] aw_open_r;
  logic [OUT_W-1:0] w_open_r;
  logic             aw_hs;
  logic             w_hs;
  logic             b_hs;

  assign aw_hs = i_m_awvalid && i_m_awready;
  assign w_hs  = i_m_wvalid && i_m_wready && i_m_wlast;
  assign b_hs  = i_m_bvalid && i_m_bready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_open_r <= '0;
      w_open_r  <= '0;
    end else begin
      aw_open_r <= aw_open_r + OUT_W'(aw_hs) - OUT_W'(b_hs);
      w_open_r  <= w_open_r + OUT_W'(w_hs) - OUT_W'(b_hs);
    end
  end

  assign o_aw_open = aw_open_r;
  assign o_w_open  = w_open_r;

  // software ring
  always_comb begin
    assume (i_cfg_ring_entries >= RING_IDX_W'(2));
    assume (i_cfg_ring_rd_idx < i_cfg_ring_entries);
    if (!i_rst_n) assume (i_cfg_ring_rd_idx == '0);
    if (i_started) assume (i_cfg_ring_entries == entries_q);
    // software reads an entry only once it is complete
    if (i_started && i_rst_n && (i_cfg_ring_rd_idx != rd_idx_q)) begin
      assume (rd_idx_q != wr_idx_q);
      assume (i_cfg_ring_rd_idx == rd_idx_next);
    end
  end

  // the slave answers only a burst whose address and last beat it has accepted
  always_comb begin
    if (i_m_bvalid) assume ((aw_open_r != '0) && (w_open_r != '0));
  end

endmodule
