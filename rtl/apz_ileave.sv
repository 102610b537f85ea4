module apz_ileave
  import apz_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // inner side
    input  logic                    i_in_rd_valid,
    input  slot_id_t                i_in_rd_slot,
    input  mode_e                   i_in_rd_mode,
    input  sym_idx_t [MAX_SEGS-1:0] i_in_rd_sym,
    output llr_t     [IL_LANES-1:0] o_in_rd_llr,
    input  logic                    i_in_wr_valid,
    input  slot_id_t                i_in_wr_slot,
    input  mode_e                   i_in_wr_mode,
    input  sym_idx_t [MAX_SEGS-1:0] i_in_wr_sym,
    input  logic     [IL_LANES-1:0] i_in_wr_mask,
    input  llr_t     [IL_LANES-1:0] i_in_wr_llr,

    // outer side
    input  logic                        i_ol_rd_valid,
    input  slot_id_t                    i_ol_rd_slot,
    input  rate_e                       i_ol_rd_rate,
    input  step_t                       i_ol_rd_step,
    output llr_t     [N_OUTER-1:0][1:0] o_ol_rd_llr,
    output pos_t     [N_OUTER-1:0][1:0] o_ol_rd_pos,
    output logic     [N_OUTER-1:0][1:0] o_ol_rd_use,
    input  logic                        i_ol_wr_valid,
    input  slot_id_t                    i_ol_wr_slot,
    input  pos_t     [N_OUTER-1:0][1:0] i_ol_wr_pos,
    input  logic     [N_OUTER-1:0][1:0] i_ol_wr_mask,
    input  llr_t     [N_OUTER-1:0][1:0] i_ol_wr_llr,

    // test error injection
    input logic i_inj_arm,
    input logic i_inj_double,

    // ecc events
    output logic     o_ecc_sec,
    output logic     o_ecc_ded,
    output slot_id_t o_ecc_slot
);

  localparam int unsigned CODE_W = LLR_W + LLR_ECC_W;
  localparam int unsigned BANK_W = $clog2(N_BANK);
  localparam int unsigned OL_LANES = 2 * N_OUTER;

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [BANK_AW-1:0] addr_t;
  typedef logic [CODE_W-1:0] code_t;

  // bank and address split
  function automatic logic [BANK_AW+BANK_W-1:0] split_pos(input pos_t pos);
    logic [9:0] upper;
    logic [8:0] third;
    logic [1:0] residue;
    upper = pos[13:4];
    if (N_BANK == 16) return {BANK_AW'(upper), BANK_W'(pos[3:0])};
    // upper div 3 as a multiply by 683 and a shift, exact for upper below 1024
    third   = 9'((20'(upper) * 20'd683) >> 11);
    residue = 2'(upper - 10'(third) * 10'd3);
    return {BANK_AW'(third), BANK_W'({residue, pos[3:0]})};
  endfunction

  function automatic pos_t join_pos(input addr_t addr, input bank_t bank);
    return pos_t'(addr) * pos_t'(N_BANK) + pos_t'(bank);
  endfunction

  // stage a, positions and codes
  pos_t [IL_LANES-1:0] in_rd_pos;
  logic [IL_LANES-1:0] in_rd_used;
  pos_t [IL_LANES-1:0] in_wr_pos;
  logic [IL_LANES-1:0] in_wr_used;
  bank_t [N_OUTER-1:0][1:0] ol_rd_bank;
  addr_t [N_OUTER-1:0][1:0] ol_rd_addr;
  logic [N_OUTER-1:0][1:0] ol_rd_use;

  apz_ileave_lanes u_in_rd_lanes (
      .i_mode(i_in_rd_mode),
      .i_sym (i_in_rd_sym),
      .o_pos (in_rd_pos),
      .o_used(in_rd_used)
  );

  apz_ileave_lanes u_in_wr_lanes (
      .i_mode(i_in_wr_mode),
      .i_sym (i_in_wr_sym),
      .o_pos (in_wr_pos),
      .o_used(in_wr_used)
  );

  apz_ileave_qpp u_qpp (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_ol_rd_valid),
      .i_rate (i_ol_rd_rate),
      .i_step (i_ol_rd_step),
      .o_bank (ol_rd_bank),
      .o_addr (ol_rd_addr),
      .o_use  (ol_rd_use)
  );

  code_t [IL_LANES-1:0] in_wr_code;
  code_t [OL_LANES-1:0] ol_wr_code;

  for (genvar n = 0; n < IL_LANES; n++) begin : g_in_enc
    apz_secded_enc #(
        .DATA_W(LLR_W)
    ) u_enc (
        .i_data(i_in_wr_llr[n]),
        .o_code(in_wr_code[n])
    );
  end

  for (genvar n = 0; n < OL_LANES; n++) begin : g_ol_enc
    apz_secded_enc #(
        .DATA_W(LLR_W)
    ) u_enc (
        .i_data(i_ol_wr_llr[n/2][n%2]),
        .o_code(ol_wr_code[n])
    );
  end

  // error injection picks the lowest written lane, inner side first
  logic                 inj_armed_r;
  logic                 inj_double_r;
  logic  [IL_LANES-1:0] in_wr_en;
  logic  [OL_LANES-1:0] ol_wr_en;
  logic  [IL_LANES-1:0] in_inj;
  logic  [OL_LANES-1:0] ol_inj;
  logic                 inj_fire;
  code_t                inj_flip;

  assign in_wr_en = {IL_LANES{i_in_wr_valid}} & in_wr_used & i_in_wr_mask;
  assign ol_wr_en = {OL_LANES{i_ol_wr_valid}} & i_ol_wr_mask;
  assign inj_fire = inj_armed_r && ((|in_wr_en) || (|ol_wr_en));

  always_comb begin
    in_inj = '0;
    ol_inj = '0;
    if (inj_armed_r) begin
      if (|in_wr_en) in_inj = in_wr_en & (~in_wr_en + 1'b1);
      else ol_inj = ol_wr_en & (~ol_wr_en + 1'b1);
    end
    inj_flip = code_t'(8);
    if (inj_double_r) inj_flip = code_t'(40);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_armed_r  <= 1'b0;
      inj_double_r <= 1'b0;
    end else if (i_inj_arm) begin
      inj_armed_r  <= 1'b1;
      inj_double_r <= i_inj_double;
    end else if (inj_fire) begin
      inj_armed_r <= 1'b0;
    end
  end

  // stage a registers
  logic                    ir_a_valid_r;
  slot_id_t                ir_a_slot_r;
  logic     [IL_LANES-1:0] ir_a_en_r;
  bank_t    [IL_LANES-1:0] ir_a_bank_r;
  addr_t    [IL_LANES-1:0] ir_a_addr_r;
  slot_id_t                iw_a_slot_r;
  logic     [IL_LANES-1:0] iw_a_en_r;
  bank_t    [IL_LANES-1:0] iw_a_bank_r;
  addr_t    [IL_LANES-1:0] iw_a_addr_r;
  code_t    [IL_LANES-1:0] iw_a_code_r;
  logic                    or_a_valid_r;
  slot_id_t                or_a_slot_r;
  logic     [OL_LANES-1:0] or_a_use_r;
  bank_t    [OL_LANES-1:0] or_a_bank_r;
  addr_t    [OL_LANES-1:0] or_a_addr_r;
  slot_id_t                ow_a_slot_r;
  logic     [OL_LANES-1:0] ow_a_en_r;
  bank_t    [OL_LANES-1:0] ow_a_bank_r;
  addr_t    [OL_LANES-1:0] ow_a_addr_r;
  code_t    [OL_LANES-1:0] ow_a_code_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ir_a_valid_r <= 1'b0;
      ir_a_en_r    <= '0;
      iw_a_en_r    <= '0;
      or_a_valid_r <= 1'b0;
      or_a_use_r   <= '0;
      ow_a_en_r    <= '0;
    end else begin
      ir_a_valid_r <= i_in_rd_valid;
      ir_a_en_r    <= {IL_LANES{i_in_rd_valid}} & in_rd_used;
      iw_a_en_r    <= in_wr_en;
      or_a_valid_r <= i_ol_rd_valid;
      or_a_use_r   <= ol_rd_use;
      ow_a_en_r    <= ol_wr_en;
    end
  end

  always_ff @(posedge i_clk) begin
    ir_a_slot_r <= i_in_rd_slot;
    iw_a_slot_r <= i_in_wr_slot;
    or_a_slot_r <= i_ol_rd_slot;
    ow_a_slot_r <= i_ol_wr_slot;
    for (int n = 0; n < IL_LANES; n++) begin
      {ir_a_addr_r[n], ir_a_bank_r[n]} <= split_pos(in_rd_pos[n]);
      {iw_a_addr_r[n], iw_a_bank_r[n]} <= split_pos(in_wr_pos[n]);
      iw_a_code_r[n] <= in_wr_code[n] ^ (in_inj[n] ? inj_flip : '0);
    end
    for (int n = 0; n < OL_LANES; n++) begin
      or_a_bank_r[n] <= ol_rd_bank[n/2][n%2];
      or_a_addr_r[n] <= ol_rd_addr[n/2][n%2];
      {ow_a_addr_r[n], ow_a_bank_r[n]} <= split_pos(i_ol_wr_pos[n/2][n%2]);
      ow_a_code_r[n] <= ol_wr_code[n] ^ (ol_inj[n] ? inj_flip : '0);
    end
  end

  // stage b, crossbars and banks
  localparam int unsigned WR_W = BANK_AW + CODE_W;

  logic [OL_LANES-1:0]              or_a_en;
  logic [  N_BANK-1:0]              ir_bank_en;
  logic [  N_BANK-1:0][BANK_AW-1:0] ir_bank_addr;
  logic [  N_BANK-1:0]              iw_bank_en;
  logic [  N_BANK-1:0][   WR_W-1:0] iw_bank_data;
  logic [  N_BANK-1:0]              or_bank_en;
  logic [  N_BANK-1:0][BANK_AW-1:0] or_bank_addr;
  logic [  N_BANK-1:0]              ow_bank_en;
  logic [  N_BANK-1:0][   WR_W-1:0] ow_bank_data;
  logic [IL_LANES-1:0][   WR_W-1:0] iw_a_data;
  logic [OL_LANES-1:0][   WR_W-1:0] ow_a_data;
  logic                             ir_conflict;
  logic                             iw_conflict;
  logic                             or_conflict;
  logic                             ow_conflict;

  assign or_a_en = {OL_LANES{or_a_valid_r}} & or_a_use_r;

  always_comb begin
    for (int n = 0; n < IL_LANES; n++) iw_a_data[n] = {iw_a_addr_r[n], iw_a_code_r[n]};
    for (int n = 0; n < OL_LANES; n++) ow_a_data[n] = {ow_a_addr_r[n], ow_a_code_r[n]};
  end

  apz_ileave_xbar #(
      .LANES (IL_LANES),
      .BANKS (N_BANK),
      .DATA_W(BANK_AW)
  ) u_ir_xbar (
      .i_en      (ir_a_en_r),
      .i_bank    (ir_a_bank_r),
      .i_data    (ir_a_addr_r),
      .o_en      (ir_bank_en),
      .o_data    (ir_bank_addr),
      .o_conflict(ir_conflict)
  );

  apz_ileave_xbar #(
      .LANES (IL_LANES),
      .BANKS (N_BANK),
      .DATA_W(WR_W)
  ) u_iw_xbar (
      .i_en      (iw_a_en_r),
      .i_bank    (iw_a_bank_r),
      .i_data    (iw_a_data),
      .o_en      (iw_bank_en),
      .o_data    (iw_bank_data),
      .o_conflict(iw_conflict)
  );

  apz_ileave_xbar #(
      .LANES (OL_LANES),
      .BANKS (N_BANK),
      .DATA_W(BANK_AW)
  ) u_or_xbar (
      .i_en      (or_a_en),
      .i_bank    (or_a_bank_r),
      .i_data    (or_a_addr_r),
      .o_en      (or_bank_en),
      .o_data    (or_bank_addr),
      .o_conflict(or_conflict)
  );

  apz_ileave_xbar #(
      .LANES (OL_LANES),
      .BANKS (N_BANK),
      .DATA_W(WR_W)
  ) u_ow_xbar (
      .i_en      (ow_a_en_r),
      .i_bank    (ow_a_bank_r),
      .i_data    (ow_a_data),
      .o_en      (ow_bank_en),
      .o_data    (ow_bank_data),
      .o_conflict(ow_conflict)
  );

  // one-read one-write banks per slot
  code_t [N_SLOT-1:0][N_BANK-1:0] bank_rdata;

  for (genvar s = 0; s < N_SLOT; s++) begin : g_slot
    for (genvar b = 0; b < N_BANK; b++) begin : g_bank
      logic             in_rd;
      logic             in_wr;
      logic             re;
      logic             we;
      addr_t            raddr;
      logic  [WR_W-1:0] wdata;

      assign in_rd = (ir_a_slot_r == slot_id_t'(s)) && ir_bank_en[b];
      assign in_wr = (iw_a_slot_r == slot_id_t'(s)) && iw_bank_en[b];
      assign re    = in_rd || ((or_a_slot_r == slot_id_t'(s)) && or_bank_en[b]);
      assign we    = in_wr || ((ow_a_slot_r == slot_id_t'(s)) && ow_bank_en[b]);
      assign raddr = in_rd ? ir_bank_addr[b] : or_bank_addr[b];
      assign wdata = in_wr ? iw_bank_data[b] : ow_bank_data[b];

      // the bank blocks its RAM while in reset, when the stage registers may still hold
      // power-up values
      apz_ileave_wbuf #(
          .WIDTH(CODE_W),
          .DEPTH(BANK_DEPTH),
          .AW   (BANK_AW)
      ) u_bank (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_re   (re),
          .i_raddr(raddr),
          .o_rdata(bank_rdata[s][b]),
          .i_we   (we),
          .i_waddr(wdata[WR_W-1-:BANK_AW]),
          .i_wdata(wdata[CODE_W-1:0])
      );
    end
  end

  // stage b registers
  logic                    ir_b_valid_r;
  slot_id_t                ir_b_slot_r;
  logic     [IL_LANES-1:0] ir_b_en_r;
  bank_t    [IL_LANES-1:0] ir_b_bank_r;
  logic                    or_b_valid_r;
  slot_id_t                or_b_slot_r;
  logic     [OL_LANES-1:0] or_b_use_r;
  bank_t    [OL_LANES-1:0] or_b_bank_r;
  pos_t     [OL_LANES-1:0] or_b_pos_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ir_b_valid_r <= 1'b0;
      ir_b_en_r    <= '0;
      or_b_valid_r <= 1'b0;
      or_b_use_r   <= '0;
    end else begin
      ir_b_valid_r <= ir_a_valid_r;
      ir_b_en_r    <= ir_a_en_r;
      or_b_valid_r <= or_a_valid_r;
      or_b_use_r   <= or_a_use_r;
    end
  end

  always_ff @(posedge i_clk) begin
    ir_b_slot_r <= ir_a_slot_r;
    or_b_slot_r <= or_a_slot_r;
    for (int n = 0; n < IL_LANES; n++) begin
      ir_b_bank_r[n] <= ir_a_bank_r[n];
    end
    for (int n = 0; n < OL_LANES; n++) begin
      or_b_bank_r[n] <= or_a_bank_r[n];
      or_b_pos_r[n]  <= join_pos(or_a_addr_r[n], or_a_bank_r[n]);
    end
  end

  // stage c, return and correction
  code_t [IL_LANES-1:0] ir_code;
  code_t [OL_LANES-1:0] or_code;
  llr_t  [IL_LANES-1:0] ir_llr;
  llr_t  [OL_LANES-1:0] or_llr;
  logic  [IL_LANES-1:0] ir_sec;
  logic  [IL_LANES-1:0] ir_ded;
  logic  [OL_LANES-1:0] or_sec;
  logic  [OL_LANES-1:0] or_ded;
  logic  [OL_LANES-1:0] or_b_en;

  assign or_b_en = {OL_LANES{or_b_valid_r}} & or_b_use_r;

  always_comb begin
    for (int n = 0; n < IL_LANES; n++) ir_code[n] = bank_rdata[ir_b_slot_r][ir_b_bank_r[n]];
    for (int n = 0; n < OL_LANES; n++) or_code[n] = bank_rdata[or_b_slot_r][or_b_bank_r[n]];
  end

  for (genvar n = 0; n < IL_LANES; n++) begin : g_in_dec
    apz_secded_dec #(
        .DATA_W(LLR_W)
    ) u_dec (
        .i_code(ir_code[n]),
        .o_data(ir_llr[n]),
        .o_sec (ir_sec[n]),
        .o_ded (ir_ded[n])
    );
  end

  for (genvar n = 0; n < OL_LANES; n++) begin : g_ol_dec
    apz_secded_dec #(
        .DATA_W(LLR_W)
    ) u_dec (
        .i_code(or_code[n]),
        .o_data(or_llr[n]),
        .o_sec (or_sec[n]),
        .o_ded (or_ded[n])
    );
  end

  llr_t [IL_LANES-1:0] in_rd_llr_r;
  llr_t [N_OUTER-1:0][1:0] ol_rd_llr_r;
  pos_t [N_OUTER-1:0][1:0] ol_rd_pos_r;
  logic [N_OUTER-1:0][1:0] ol_rd_use_r;

  always_ff @(posedge i_clk) begin
    for (int n = 0; n < IL_LANES; n++) begin
      in_rd_llr_r[n] <= ir_b_en_r[n] ? ir_llr[n] : '0;
    end
    for (int n = 0; n < OL_LANES; n++) begin
      ol_rd_llr_r[n/2][n%2] <= or_b_en[n] ? or_llr[n] : '0;
      ol_rd_pos_r[n/2][n%2] <= or_b_pos_r[n];
      ol_rd_use_r[n/2][n%2] <= or_b_use_r[n];
    end
  end

  assign o_in_rd_llr = in_rd_llr_r;
  assign o_ol_rd_llr = ol_rd_llr_r;
  assign o_ol_rd_pos = ol_rd_pos_r;
  assign o_ol_rd_use = ol_rd_use_r;

  // ecc events, one side a cycle and the other pending
  logic     in_ev_sec;
  logic     in_ev_ded;
  logic     ol_ev_sec;
  logic     ol_ev_ded;
  logic     in_pend_sec_r;
  logic     in_pend_ded_r;
  slot_id_t in_pend_slot_r;
  logic     ol_pend_sec_r;
  logic     ol_pend_ded_r;
  slot_id_t ol_pend_slot_r;
  logic     in_cur_sec;
  logic     in_cur_ded;
  slot_id_t in_cur_slot;
  logic     ol_cur_sec;
  logic     ol_cur_ded;
  slot_id_t ol_cur_slot;
  logic     grant_ol;
  logic     last_ol_r;

  assign in_ev_sec   = ir_b_valid_r && |(ir_b_en_r & ir_sec);
  assign in_ev_ded   = ir_b_valid_r && |(ir_b_en_r & ir_ded);
  assign ol_ev_sec   = or_b_valid_r && |(or_b_en & or_sec);
  assign ol_ev_ded   = or_b_valid_r && |(or_b_en & or_ded);
  assign in_cur_sec  = in_ev_sec || in_pend_sec_r;
  assign in_cur_ded  = in_ev_ded || in_pend_ded_r;
  assign in_cur_slot = (in_ev_sec || in_ev_ded) ? ir_b_slot_r : in_pend_slot_r;
  assign ol_cur_sec  = ol_ev_sec || ol_pend_sec_r;
  assign ol_cur_ded  = ol_ev_ded || ol_pend_ded_r;
  assign ol_cur_slot = (ol_ev_sec || ol_ev_ded) ? or_b_slot_r : ol_pend_slot_r;

  // alternate when both sides have an event
  always_comb begin
    if ((in_cur_sec || in_cur_ded) && (ol_cur_sec || ol_cur_ded)) grant_ol = !last_ol_r;
    else grant_ol = ol_cur_sec || ol_cur_ded;
  end

  logic ecc_sec_r;
  logic ecc_ded_r;
  slot_id_t ecc_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_sec_r      <= 1'b0;
      ecc_ded_r      <= 1'b0;
      ecc_slot_r     <= '0;
      in_pend_sec_r  <= 1'b0;
      in_pend_ded_r  <= 1'b0;
      in_pend_slot_r <= '0;
      ol_pend_sec_r  <= 1'b0;
      ol_pend_ded_r  <= 1'b0;
      ol_pend_slot_r <= '0;
      last_ol_r      <= 1'b0;
    end else begin
      if (grant_ol) begin
        ecc_sec_r      <= ol_cur_sec;
        ecc_ded_r      <= ol_cur_ded;
        ecc_slot_r     <= ol_cur_slot;
        ol_pend_sec_r  <= 1'b0;
        ol_pend_ded_r  <= 1'b0;
        in_pend_sec_r  <= in_cur_sec;
        in_pend_ded_r  <= in_cur_ded;
        in_pend_slot_r <= in_cur_slot;
      end else begin
        ecc_sec_r      <= in_cur_sec;
        ecc_ded_r      <= in_cur_ded;
        ecc_slot_r     <= in_cur_slot;
        in_pend_sec_r  <= 1'b0;
        in_pend_ded_r  <= 1'b0;
        ol_pend_sec_r  <= ol_cur_sec;
        ol_pend_ded_r  <= ol_cur_ded;
        ol_pend_slot_r <= ol_cur_slot;
      end
      if ((in_cur_sec || in_cur_ded) && (ol_cur_sec || ol_cur_ded)) last_ol_r <= grant_ol;
    end
  end

  assign o_ecc_sec  = ecc_sec_r;
  assign o_ecc_ded  = ecc_ded_r;
  assign o_ecc_slot = ecc_slot_r;

`ifndef SYNTHESIS
  logic ol_wr_range;

  always_comb begin
    ol_wr_range = 1'b1;
    for (int n = 0; n < OL_LANES; n++) begin
      if (ol_wr_en[n] && (i_ol_wr_pos[n/2][n%2] >= pos_t'(N_CODED))) ol_wr_range = 1'b0;
    end
  end

  // bank conflicts
  a_inner_read_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !ir_conflict)
  else $error("apz_ileave: two inner reads in one bank");

  a_inner_write_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !iw_conflict)
  else $error("apz_ileave: two inner writes in one bank");

  a_outer_read_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !or_conflict)
  else $error("apz_ileave: two outer reads in one bank");

  a_outer_write_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !ow_conflict)
  else $error("apz_ileave: two outer writes in one bank");

  // sides on separate slots
  a_side_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((|ir_a_en_r) || (|iw_a_en_r)) && ((|or_a_en) || (|ow_a_en_r)) |->
      ((|ir_a_en_r) ? ir_a_slot_r : iw_a_slot_r) != ((|or_a_en) ? or_a_slot_r : ow_a_slot_r))
  else $error("apz_ileave: inner and outer sides on one slot");

  a_side_slots_inner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (|ir_a_en_r) && (|iw_a_en_r) |-> ir_a_slot_r == iw_a_slot_r)
  else $error("apz_ileave: inner reads and writes on different slots");

  a_side_slots_outer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (|or_a_en) && (|ow_a_en_r) |-> or_a_slot_r == ow_a_slot_r)
  else $error("apz_ileave: outer reads and writes on different slots");

  a_write_positions :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ol_wr_range)
  else $error("apz_ileave: outer write position past the codeword");
`endif

  if (!PARAMS_OK) begin : g_params
    $error("apz_ileave: illegal build parameters");
  end

endmodule
