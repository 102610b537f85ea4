module apz_encoder
  import apz_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dp_rst_n,
    input logic i_soft_busy,

    // settings, sampled at the start of every frame
    input logic   i_cfg_enable,
    input mode_e  i_cfg_mode,
    input rate_e  i_cfg_rate,
    input count_t i_cfg_pulse,

    // user frames
    input  logic        i_data_tvalid,
    output logic        o_data_tready,
    input  logic [63:0] i_data_tdata,
    input  logic [ 7:0] i_data_tkeep,
    input  logic        i_data_tlast,

    // slot stream, tlast on the last beat of each codeword
    output logic              o_tx_tvalid,
    input  logic              i_tx_tready,
    output logic [BEAT_W-1:0] o_tx_tdata,
    output logic              o_tx_tlast,

    // counter events
    output logic o_ev_frame,
    output logic o_ev_len_err
);

  localparam int unsigned BANKS = ENC_BANKS;
  localparam int unsigned ROW_AW = ENC_ROW_AW;
  localparam int unsigned BIT_AW = ENC_BIT_AW;
  localparam int unsigned BANK_W = 1 << BIT_AW;
  localparam int unsigned QUEUE_W = 24;
  localparam int unsigned QUEUE_CW = $clog2(QUEUE_W + 1);

  // the datapath is in reset under either reset
  logic                              dp_rst_n;

  logic   [         2:0]             bits_head;
  logic   [QUEUE_CW-1:0]             bits_count;
  logic   [         1:0]             bits_pop;

  logic                              frame_valid;
  mode_e                             frame_mode;
  rate_e                             frame_rate;
  count_t                            frame_pulse;
  logic                              frame_end;
  logic                              frame_len_err;
  logic                              frame_done;

  logic                              wr_free;
  logic                              wr_valid;
  logic   [   BANKS-1:0][ROW_AW-1:0] wr_row;
  logic   [   BANKS-1:0][BIT_AW-1:0] wr_bit;
  logic   [   BANKS-1:0]             wr_data;

  logic                              rd_full;
  mode_e                             rd_mode;
  count_t                            rd_pulse;
  logic                              rd_len_err;
  logic                              rd_valid;
  logic   [  ROW_AW-1:0]             rd_row;
  logic   [   BANKS-1:0][BANK_W-1:0] rd_data;
  logic                              rd_release;

  assign dp_rst_n = i_rst_n && i_dp_rst_n;

  apz_encoder_input #(
      .QUEUE_W(QUEUE_W)
  ) u_input (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_dp_rst_n     (dp_rst_n),
      .i_cfg_enable   (i_cfg_enable),
      .i_cfg_mode     (i_cfg_mode),
      .i_cfg_rate     (i_cfg_rate),
      .i_cfg_pulse    (i_cfg_pulse),
      .i_data_tvalid  (i_data_tvalid),
      .o_data_tready  (o_data_tready),
      .i_data_tdata   (i_data_tdata),
      .i_data_tkeep   (i_data_tkeep),
      .i_data_tlast   (i_data_tlast),
      .o_bits_head    (bits_head),
      .o_bits_count   (bits_count),
      .i_bits_pop     (bits_pop),
      .o_frame_valid  (frame_valid),
      .o_frame_mode   (frame_mode),
      .o_frame_rate   (frame_rate),
      .o_frame_pulse  (frame_pulse),
      .o_frame_end    (frame_end),
      .o_frame_len_err(frame_len_err),
      .i_frame_done   (frame_done)
  );

  apz_encoder_coder #(
      .QUEUE_CW(QUEUE_CW)
  ) u_coder (
      .i_clk        (i_clk),
      .i_rst_n      (dp_rst_n),
      .i_bits_head  (bits_head),
      .i_bits_count (bits_count),
      .o_bits_pop   (bits_pop),
      .i_frame_valid(frame_valid),
      .i_frame_rate (frame_rate),
      .i_frame_end  (frame_end),
      .o_frame_done (frame_done),
      .i_wr_free    (wr_free),
      .o_wr_valid   (wr_valid),
      .o_wr_row     (wr_row),
      .o_wr_bit     (wr_bit),
      .o_wr_data    (wr_data)
  );

  apz_encoder_buffer u_buffer (
      .i_clk           (i_clk),
      .i_rst_n         (dp_rst_n),
      .o_wr_free       (wr_free),
      .i_wr_valid      (wr_valid),
      .i_wr_row        (wr_row),
      .i_wr_bit        (wr_bit),
      .i_wr_data       (wr_data),
      .i_commit        (frame_done),
      .i_commit_mode   (frame_mode),
      .i_commit_pulse  (frame_pulse),
      .i_commit_len_err(frame_len_err),
      .o_rd_full       (rd_full),
      .o_rd_mode       (rd_mode),
      .o_rd_pulse      (rd_pulse),
      .o_rd_len_err    (rd_len_err),
      .i_rd_valid      (rd_valid),
      .i_rd_row        (rd_row),
      .o_rd_data       (rd_data),
      .i_release       (rd_release)
  );

  apz_encoder_mapper u_mapper (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_dp_rst_n  (dp_rst_n),
      .i_soft_busy (i_soft_busy),
      .i_rd_full   (rd_full),
      .i_rd_mode   (rd_mode),
      .i_rd_pulse  (rd_pulse),
      .i_rd_len_err(rd_len_err),
      .o_rd_valid  (rd_valid),
      .o_rd_row    (rd_row),
      .i_rd_data   (rd_data),
      .o_release   (rd_release),
      .o_tx_tvalid (o_tx_tvalid),
      .i_tx_tready (i_tx_tready),
      .o_tx_tdata  (o_tx_tdata),
      .o_tx_tlast  (o_tx_tlast),
      .o_ev_frame  (o_ev_frame),
      .o_ev_len_err(o_ev_len_err)
  );

  // assertions
`ifndef SYNTHESIS
  if (!PARAMS_OK) begin : g_params
    $error("apz_encoder: build parameters out of range");
  end

  no_input_in_reset :
  assert property (@(posedge i_clk) (!i_rst_n || !i_dp_rst_n) |-> !o_data_tready);

  tx_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tx_tvalid && !i_tx_tready |=> o_tx_tvalid && $stable(
      o_tx_tdata
  ) && $stable(
      o_tx_tlast
  ));

  // a soft reset ends the stream after the beat on offer
  no_new_beat_in_soft_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_soft_busy && $past(
      i_soft_busy
  ) && o_tx_tvalid |-> $past(
      o_tx_tvalid && !i_tx_tready
  ) && $stable(
      o_tx_tdata
  ));

  tx_held_across_soft_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_dp_rst_n && o_tx_tvalid && !i_tx_tready |=> o_tx_tvalid);
`endif

endmodule
