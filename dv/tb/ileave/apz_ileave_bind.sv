bind apz_ileave apz_ileave_check #(
    .OL_LANES(OL_LANES)
) u_check (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_in_rd_en  (ir_a_en_r),
    .i_in_rd_slot(ir_a_slot_r),
    .i_in_rd_pos (in_rd_pos_a),
    .i_in_rd_new (ir_a_first_r),
    .i_in_wr_en  (iw_a_en_r),
    .i_in_wr_new (iw_a_first_r),
    .i_in_wr_slot(iw_a_slot_r),
    .i_in_wr_pos (in_wr_pos_a),
    .i_ol_rd_en  (or_a_en),
    .i_ol_rd_slot(or_a_slot_r),
    .i_ol_rd_pos (ol_rd_pos_a),
    .i_ol_rd_new (or_a_first_r),
    .i_ol_wr_en  (ow_a_en_r),
    .i_ol_wr_slot(ow_a_slot_r),
    .i_ol_wr_pos (ol_wr_pos_a)
);
