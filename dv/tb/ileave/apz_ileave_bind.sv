bind apz_ileave apz_ileave_check #(
    .OL_LANES(OL_LANES)
) u_check (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_in_rd_valid(i_in_rd_valid),
    .i_in_rd_sym  (i_in_rd_sym),
    .i_in_wr_valid(i_in_wr_valid),
    .i_in_wr_sym  (i_in_wr_sym),
    .i_ol_rd_valid(i_ol_rd_valid),
    .i_ol_rd_step (i_ol_rd_step),
    .i_in_rd_en   (ir_a_en_r),
    .i_in_rd_slot (ir_a_slot_r),
    .i_in_rd_addr (ir_a_addr_r),
    .i_in_rd_bank (ir_a_bank_r),
    .i_in_wr_en   (iw_a_en_r),
    .i_in_wr_slot (iw_a_slot_r),
    .i_in_wr_addr (iw_a_addr_r),
    .i_in_wr_bank (iw_a_bank_r),
    .i_ol_rd_en   (or_a_en),
    .i_ol_rd_slot (or_a_slot_r),
    .i_ol_rd_addr (or_a_addr_r),
    .i_ol_rd_bank (or_a_bank_r),
    .i_ol_wr_en   (ow_a_en_r),
    .i_ol_wr_slot (ow_a_slot_r),
    .i_ol_wr_addr (ow_a_addr_r),
    .i_ol_wr_bank (ow_a_bank_r)
);
