module apz_outer_siso
  import apz_pkg::*;
  import apz_outer_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // pass control
    input  logic     i_start,
    input  slot_id_t i_start_slot,
    input  decbuf_t  i_start_dec,
    // the pass needs only the rate of the descriptor
    /* verilator lint_off UNUSEDSIGNAL */
    input  desc_t    i_start_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     i_start_first,
    input  logic     i_cancel,
    output logic     o_busy,
    output logic     o_done,

    // extrinsic memory, outer order, ILV_RD_LAT cycles from request to data
    output logic                        o_ol_rd_valid,
    output slot_id_t                    o_ol_rd_slot,
    output rate_e                       o_ol_rd_rate,
    output step_t                       o_ol_rd_step,
    input  llr_t     [N_OUTER-1:0][1:0] i_ol_rd_llr,
    input  pos_t     [N_OUTER-1:0][1:0] i_ol_rd_pos,
    input  logic     [N_OUTER-1:0][1:0] i_ol_rd_use,
    output logic                        o_ol_wr_valid,
    output slot_id_t                    o_ol_wr_slot,
    output pos_t     [N_OUTER-1:0][1:0] o_ol_wr_pos,
    output logic     [N_OUTER-1:0][1:0] o_ol_wr_mask,
    output llr_t     [N_OUTER-1:0][1:0] o_ol_wr_llr,

    // info-bit decisions
    output logic                  o_dec_valid,
    output decbuf_t               o_dec_buf,
    output step_t                 o_dec_step,
    output logic    [N_OUTER-1:0] o_dec_bits,
    output logic    [N_OUTER-1:0] o_dec_use
);

  // pass control
  slot_id_t pass_slot;
  decbuf_t  pass_dec;
  rate_e    pass_rate;
  logic     pass_first;
  logic     ret_valid;
  step_t    ret_step;
  logic     al_valid;
  logic     al_first;
  logic     al_punct;
  logic     ws_we;
  ws_addr_t ws_waddr;
  logic     alpha_we;
  logic     ws_re;
  ws_addr_t ws_raddr;
  logic     bnd_re;
  win_idx_t bnd_raddr;
  logic     bt_valid;
  logic     bt_valid_last;
  logic     bt_first;
  logic     bt_first_last;
  logic     bt_seg_end;
  logic     bnd_we;
  win_idx_t bnd_waddr;
  logic     wr_valid;
  logic     wr_valid_last;
  logic     wr_punct;
  step_t    wr_step;

  apz_outer_ctrl u_ctrl (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (i_start),
      .i_start_slot   (i_start_slot),
      .i_start_dec    (i_start_dec),
      .i_start_rate   (i_start_desc.rate),
      .i_start_first  (i_start_first),
      .i_cancel       (i_cancel),
      .o_busy         (o_busy),
      .o_done         (o_done),
      .o_slot         (pass_slot),
      .o_dec_buf      (pass_dec),
      .o_rate         (pass_rate),
      .o_first        (pass_first),
      .o_rd_valid     (o_ol_rd_valid),
      .o_rd_step      (o_ol_rd_step),
      .o_ret_valid    (ret_valid),
      .o_ret_step     (ret_step),
      .o_al_valid     (al_valid),
      .o_al_first     (al_first),
      .o_al_punct     (al_punct),
      .o_ws_we        (ws_we),
      .o_ws_waddr     (ws_waddr),
      .o_alpha_we     (alpha_we),
      .o_ws_re        (ws_re),
      .o_ws_raddr     (ws_raddr),
      .o_bnd_re       (bnd_re),
      .o_bnd_raddr    (bnd_raddr),
      .o_bt_valid     (bt_valid),
      .o_bt_valid_last(bt_valid_last),
      .o_bt_first     (bt_first),
      .o_bt_first_last(bt_first_last),
      .o_bt_seg_end   (bt_seg_end),
      .o_bnd_we       (bnd_we),
      .o_bnd_waddr    (bnd_waddr),
      .o_wr_valid     (wr_valid),
      .o_wr_valid_last(wr_valid_last),
      .o_wr_punct     (wr_punct),
      .o_wr_step      (wr_step)
  );

  assign o_ol_rd_slot = pass_slot;
  assign o_ol_rd_rate = pass_rate;

  // boundary stores
  metric_t [N_OUTER-1:0] alpha_end;
  metric_t [N_OUTER-1:0] beta_end;
  metric_t [N_OUTER-1:0] alpha_init;
  metric_t [N_OUTER-1:0] beta_init;

  apz_outer_bound u_bound (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_slot      (pass_slot),
      .i_first     (pass_first),
      .i_alpha_we  (alpha_we),
      .i_alpha_end (alpha_end),
      .o_alpha_init(alpha_init),
      .i_beta_re   (bnd_re),
      .i_beta_raddr(bnd_raddr),
      .i_beta_we   (bnd_we),
      .i_beta_waddr(bnd_waddr),
      .i_beta_end  (beta_end),
      .i_seg_end   (bt_seg_end),
      .o_beta_init (beta_init)
  );

  // window engines
  for (genvar e = 0; e < N_OUTER; e++) begin : g_engine
    localparam bit LAST = e == N_OUTER - 1;

    apz_outer_engine u_engine (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_rd_llr    (i_ol_rd_llr[e]),
        .i_rd_pos    (i_ol_rd_pos[e]),
        .i_al_valid  (al_valid),
        .i_al_first  (al_first),
        .i_al_punct  (al_punct),
        .i_alpha_init(alpha_init[e]),
        .i_ws_we     (ws_we),
        .i_ws_waddr  (ws_waddr),
        .i_ws_re     (ws_re),
        .i_ws_raddr  (ws_raddr),
        .i_bt_valid  (LAST ? bt_valid_last : bt_valid),
        .i_bt_first  (LAST ? bt_first_last : bt_first),
        .i_beta_init (beta_init[e]),
        .o_alpha     (alpha_end[e]),
        .o_beta      (beta_end[e]),
        .o_wr_llr    (o_ol_wr_llr[e]),
        .o_wr_pos    (o_ol_wr_pos[e]),
        .o_dec       (o_dec_bits[e])
    );

    assign o_ol_wr_mask[e][0] = wr_valid && !wr_punct && (LAST ? wr_valid_last : 1'b1);
    assign o_ol_wr_mask[e][1] = wr_valid && (LAST ? wr_valid_last : 1'b1);
    assign o_dec_use[e]       = wr_valid && (LAST ? wr_valid_last : 1'b1);
  end

  // extrinsic and decision writes
  assign o_ol_wr_valid = wr_valid;
  assign o_ol_wr_slot  = pass_slot;
  assign o_dec_valid   = wr_valid;
  assign o_dec_buf     = pass_dec;
  assign o_dec_step    = wr_step;

`ifndef SYNTHESIS
  // the memory's use flags agree with the puncturing and the segment lengths
  for (genvar e = 0; e < N_OUTER; e++) begin : g_use_check
    localparam bit LAST = e == N_OUTER - 1;
    logic step_used;
    logic punctured;
    assign step_used = !LAST || (ret_step < last_len(pass_rate));
    assign punctured = (pass_rate == RATE_2_3) && ret_step[0];
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     ret_valid |-> i_ol_rd_use[e] == {step_used, step_used && !punctured})
    else $error("engine %0d step %0d: memory use flags %b", e, ret_step, i_ol_rd_use[e]);
  end
`endif

  // build parameters
  if (!PARAMS_OK) begin : g_params_bad
    $error("apz_pkg build parameters out of range");
  end
  if (!GEOMETRY_OK) begin : g_geometry_bad
    $error("outer engines do not share one window count");
  end

endmodule
