module apz_dma_formal
  import apz_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dp_rst_n,

    input logic        i_cfg_enable,
    input logic [39:0] i_cfg_ring_base,
    input logic [15:0] i_cfg_ring_entries,
    input logic [15:0] i_cfg_ring_rd_idx,
    input logic [31:0] i_cfg_bresp_timeout,

    input logic                        i_cmp_valid,
    input cw_result_t                  i_cmp,
    input logic       [DEC_WORD_W-1:0] i_dec_rd_data,

    input logic i_soft_req,
    input logic i_lost_valid,
    input seq_t i_lost_upto,

    input logic       i_m_awready,
    input logic       i_m_wready,
    input logic       i_m_bvalid,
    input logic [1:0] i_m_bresp,
    input logic [3:0] i_m_bid
);

  localparam int unsigned OWED_MAX = 8;
  localparam int unsigned W_AHEAD = 4;
  localparam int unsigned OUT_W = 5;

  // sizes copied from the dma
  always_comb f_sizes : assert (OWED_MAX == u_dma.OWED_MAX && W_AHEAD == u_dma.W_AHEAD);

  logic    [          15:0] ring_wr_idx;
  logic                     cmp_ready;
  logic                     dec_rd_valid;
  decbuf_t                  dec_rd_buf;
  logic    [DEC_ADDR_W-1:0] dec_rd_word;
  logic                     dec_free_valid;
  decbuf_t                  dec_free_buf;
  logic                     drained;
  seq_t                     oldest;
  logic                     awvalid;
  logic    [          39:0] awaddr;
  logic    [           7:0] awlen;
  logic    [           2:0] awsize;
  logic    [           1:0] awburst;
  logic    [           3:0] awid;
  logic    [           3:0] awcache;
  logic    [           2:0] awprot;
  logic                     wvalid;
  logic    [         127:0] wdata;
  logic    [          15:0] wstrb;
  logic                     wlast;
  logic                     bready;
  logic                     halted;
  logic                     ev_record;
  logic                     ev_axi_err;
  logic                     ev_timeout;

  apz_dma u_dma (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_dp_rst_n         (i_dp_rst_n),
      .i_cfg_enable       (i_cfg_enable),
      .i_cfg_ring_base    (i_cfg_ring_base),
      .i_cfg_ring_entries (i_cfg_ring_entries),
      .i_cfg_ring_rd_idx  (i_cfg_ring_rd_idx),
      .i_cfg_bresp_timeout(i_cfg_bresp_timeout),
      .o_ring_wr_idx      (ring_wr_idx),
      .i_cmp_valid        (i_cmp_valid),
      .o_cmp_ready        (cmp_ready),
      .i_cmp              (i_cmp),
      .o_dec_rd_valid     (dec_rd_valid),
      .o_dec_rd_buf       (dec_rd_buf),
      .o_dec_rd_word      (dec_rd_word),
      .i_dec_rd_data      (i_dec_rd_data),
      .o_dec_free_valid   (dec_free_valid),
      .o_dec_free_buf     (dec_free_buf),
      .i_soft_req         (i_soft_req),
      .o_drained          (drained),
      .i_lost_valid       (i_lost_valid),
      .i_lost_upto        (i_lost_upto),
      .o_oldest_unreported(oldest),
      .o_m_awvalid        (awvalid),
      .i_m_awready        (i_m_awready),
      .o_m_awaddr         (awaddr),
      .o_m_awlen          (awlen),
      .o_m_awsize         (awsize),
      .o_m_awburst        (awburst),
      .o_m_awid           (awid),
      .o_m_awcache        (awcache),
      .o_m_awprot         (awprot),
      .o_m_wvalid         (wvalid),
      .i_m_wready         (i_m_wready),
      .o_m_wdata          (wdata),
      .o_m_wstrb          (wstrb),
      .o_m_wlast          (wlast),
      .i_m_bvalid         (i_m_bvalid),
      .o_m_bready         (bready),
      .i_m_bresp          (i_m_bresp),
      .i_m_bid            (i_m_bid),
      .o_busy             (),
      .o_halted           (halted),
      .o_ev_record        (ev_record),
      .o_ev_axi_err       (ev_axi_err),
      .o_ev_timeout       (ev_timeout)
  );

  // reset in the first cycle
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  // ring, slave and write responses owed
  logic [OUT_W-1:0] aw_open;
  logic [OUT_W-1:0] w_open;

  apz_dma_env #(
      .OUT_W(OUT_W)
  ) u_env (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_started         (started_r),
      .i_cfg_ring_entries(i_cfg_ring_entries),
      .i_cfg_ring_rd_idx (i_cfg_ring_rd_idx),
      .i_ring_wr_idx     (ring_wr_idx),
      .i_m_awvalid       (awvalid),
      .i_m_awready       (i_m_awready),
      .i_m_wvalid        (wvalid),
      .i_m_wready        (i_m_wready),
      .i_m_wlast         (wlast),
      .i_m_bvalid        (i_m_bvalid),
      .i_m_bready        (bready),
      .o_aw_open         (aw_open),
      .o_w_open          (w_open)
  );

  // previous-cycle datapath reset and drain
  logic dp_q;
  logic drained_q;

  always_ff @(posedge i_clk) begin
    dp_q      <= i_dp_rst_n;
    drained_q <= drained;
  end

  // completions and datapath reset
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (i_cmp_valid) assume (i_cmp.desc.seq == oldest);
    assume (i_dp_rst_n || i_soft_req);
    if (started_r && i_rst_n && dp_q && !i_dp_rst_n) assume (drained_q);
  end

  // invariants for the induction step
  logic             dp_rst_n;
  logic [OUT_W-1:0] in_flight;
  logic             reserved;

  assign dp_rst_n = i_rst_n && i_dp_rst_n;
  assign in_flight = OUT_W'(u_dma.u_wr.u_aw_cmd.count_r) + OUT_W'(u_dma.u_wr.awvalid_r) +
      u_dma.u_resp.owed_r - u_dma.u_resp.stale_r + OUT_W'(u_dma.resp_valid);
  assign reserved = u_dma.state_r inside {DMA_DATA, DMA_DATA_RESP, DMA_STATUS, DMA_STATUS_RESP};

  always_comb begin
    if (started_r && i_rst_n) begin
      f_slave_owed : assert (aw_open == u_dma.u_resp.owed_r && w_open == u_dma.u_resp.due_r);
      f_owed_room : assert (u_dma.u_resp.owed_r + OUT_W'(u_dma.u_wr.awvalid_r) <= OUT_W'(OWED_MAX));
      f_wq_room : assert (u_dma.u_wr.wq_count + 3'(u_dma.u_wr.awvalid_r) <= 3'(W_AHEAD));
      f_due :
      assert (u_dma.u_resp.owed_r - u_dma.u_resp.due_r ==
          OUT_W'(u_dma.u_wr.wq_count) + OUT_W'(u_dma.u_wr.wvalid_r && u_dma.u_wr.wlast_r));
      f_data_room :
      assert (4'(u_dma.u_wr.data_count) + 4'(u_dma.u_wr.inflight) <= 4'(DEC_RD_LAT + 4));
      f_wr_range : assert (ring_wr_idx < i_cfg_ring_entries);
      if (dp_rst_n) begin
        f_pending : assert (u_dma.pending_r == in_flight);
        if (u_dma.state_r inside {DMA_IDLE, DMA_SPACE, DMA_STATUS})
          f_pending_idle : assert (u_dma.pending_r == '0);
        if (u_dma.state_r != DMA_IDLE && !u_dma.lost_r)
          f_cmp_seq : assert (u_dma.cmp_r.desc.seq == oldest);
        if (reserved) f_status_seq : assert (u_dma.status_r[0][SEQ_W-1:0] == oldest);
        if (u_dma.state_r != DMA_IDLE && u_dma.lost_r)
          f_lost_live : assert (u_dma.lost_have_r && u_dma.lost_upto_r != oldest);
      end
    end
  end

endmodule
