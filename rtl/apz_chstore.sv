module apz_chstore
  import apz_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // symbols from the compressor
    input logic                     i_cw_start,
    input logic                     i_sym_valid,
    input sym_t                     i_sym,
    input logic                     i_sym_cw_last,
    input logic     [OVF_CNT_W-1:0] i_sym_ovf_count,
    input ap_mask_t                 i_sym_absent,
    input logic                     i_ev_commit,
    input desc_t                    i_ev_desc,
    input logic                     i_ev_discard,
    input logic                     i_ev_lost,

    // sync loss and discard straight from the ingest, ahead of the compressor
    input logic i_cw_lost,
    input logic i_cw_discard,

    // filling status for the ingest
    output logic o_buf_free,

    // ready codewords, in acceptance order
    output logic                   o_rdy_valid,
    input  logic                   i_rdy_ready,
    output chbuf_t                 o_rdy_buf,
    output desc_t                  o_rdy_desc,
    output logic   [OVF_CNT_W-1:0] o_rdy_ovf_count,
    output logic                   o_rdy_sync_lost,
    input  logic                   i_rel_valid,
    input  chbuf_t                 i_rel_buf,

    // row reads for the inner siso, CHS_RD_LAT cycles from request to data
    input  logic                  i_rd_valid,
    input  chbuf_t                i_rd_buf,
    input  row_t                  i_rd_row,
    output sym_t   [ROW_SYMS-1:0] o_rd_sym,

    // test error injection
    input logic i_inj_arm,
    input logic i_inj_double,

    // ecc events, one pulse per corrected or detected symbol read
    output logic   o_ecc_sec,
    output logic   o_ecc_ded,
    output chbuf_t o_ecc_buf
);

  localparam int unsigned CODE_W = SYM_W + SYM_ECC_W;
  localparam int unsigned ROW_W_BITS = ROW_SYMS * CODE_W;
  localparam int unsigned GATHER_W = $clog2(ROW_SYMS);

  // injected bits sit on data positions of the first symbol of the row
  localparam int unsigned INJ_BIT_A = 3;
  localparam int unsigned INJ_BIT_B = 5;

  // record slots, the accepted codewords and the discarded ones still draining
  localparam int unsigned REC_SLOTS = N_CHREC + N_CHDISCARD;
  localparam int unsigned REC_W = $clog2(REC_SLOTS);
  localparam int unsigned REC_CNT_W = $clog2(REC_SLOTS + 1);
  localparam int unsigned INDEX_MAX = (REC_SLOTS > N_CHBUF) ? REC_SLOTS : N_CHBUF;

  typedef logic [REC_W-1:0] rec_t;

  // buffer ownership
  buf_state_e                  state_r         [   N_CHBUF];
  buf_state_e                  state_nxt       [   N_CHBUF];
  logic       [   N_CHBUF-1:0] is_free;
  logic       [   N_CHBUF-1:0] alloc_oh;

  // codeword records in acceptance order, each with its buffer until it lost sync or was discarded
  logic       [ REC_SLOTS-1:0] live_r;
  logic       [ REC_SLOTS-1:0] live_nxt;
  logic       [ REC_SLOTS-1:0] fill_r;
  logic       [ REC_SLOTS-1:0] fill_nxt;
  logic       [ REC_SLOTS-1:0] committed_r;
  logic       [ REC_SLOTS-1:0] committed_nxt;
  logic       [ REC_SLOTS-1:0] lost_r;
  logic       [ REC_SLOTS-1:0] lost_nxt;
  logic       [ REC_SLOTS-1:0] discarded_r;
  logic       [ REC_SLOTS-1:0] discarded_nxt;
  logic       [   N_CHBUF-1:0] rec_buf_r       [ REC_SLOTS];
  logic       [   N_CHBUF-1:0] rec_buf_nxt     [ REC_SLOTS];
  logic       [ REC_SLOTS-1:0] older_r         [ REC_SLOTS];
  logic       [ REC_SLOTS-1:0] older_nxt       [ REC_SLOTS];
  rec_t                        cur_rec_r;
  rec_t                        cur_rec_nxt;
  logic                        cur_counted_r;
  logic                        cur_counted_nxt;
  logic                        cur_lost_r;
  logic                        cur_lost_nxt;
  desc_t                       desc_r          [ REC_SLOTS];
  desc_t                       desc_nxt        [ REC_SLOTS];
  logic       [ OVF_CNT_W-1:0] ovf_r           [ REC_SLOTS];
  logic       [ OVF_CNT_W-1:0] ovf_nxt         [ REC_SLOTS];
  ap_mask_t                    absent_r        [ REC_SLOTS];
  ap_mask_t                    absent_nxt      [ REC_SLOTS];
  logic       [ REC_SLOTS-1:0] is_fill;
  logic       [ REC_SLOTS-1:0] is_open;
  logic       [ REC_SLOTS-1:0] fill_oh;
  logic       [ REC_SLOTS-1:0] head_oh;
  logic       [ REC_SLOTS-1:0] open_oh;
  logic       [ REC_SLOTS-1:0] rec_alloc_oh;
  rec_t                        fill_rec;
  rec_t                        head_rec;
  rec_t                        open_rec;
  rec_t                        alloc_rec;
  logic       [   N_CHBUF-1:0] fill_buf_oh;
  logic       [   N_CHBUF-1:0] head_buf_oh;
  logic       [   N_CHBUF-1:0] open_buf_oh;
  logic       [   N_CHBUF-1:0] lost_buf_oh;
  logic                        buf_ok;
  logic                        discard_free;
  logic                        discard_counted;
  logic                        accept_ok;
  logic                        slot_ok;
  logic                        rec_ok;

  // offer and free counts of the next cycle, registered for the ports
  logic       [ REC_SLOTS-1:0] next_head_oh;
  rec_t                        next_head_rec;
  logic       [           1:0] next_free_bufs;
  logic       [ REC_CNT_W-1:0] next_accepted;
  logic       [ REC_CNT_W-1:0] next_free_slots;
  logic                        rdy_valid_r;
  chbuf_t                      rdy_buf_r;
  desc_t                       rdy_desc_r;
  logic       [ OVF_CNT_W-1:0] rdy_ovf_r;
  logic                        rdy_lost_r;
  logic                        buf_free_r;
  logic                        buf_spare_r;
  logic                        accept_free_r;
  logic                        accept_spare_r;
  logic                        slot_free_r;
  logic                        slot_spare_r;

  // row gathering
  logic       [  GATHER_W-1:0] gather_r;
  logic       [  GATHER_W-1:0] gather_nxt;
  row_t                        row_r;
  row_t                        row_nxt;
  logic       [    CODE_W-1:0] code_r          [ROW_SYMS-1];
  logic       [    CODE_W-1:0] sym_code;
  logic       [ROW_W_BITS-1:0] wr_data;
  logic                        wr_en;
  logic                        wr_last;
  logic                        row_write;
  logic                        inj_arm_r;
  logic                        inj_double_r;

  // symbol input and row write stages
  logic                        in_valid_r;
  logic       [  GATHER_W-1:0] in_slot_r;
  sym_t                        in_sym_r;
  logic                        wr_pend_r;
  logic       [   N_CHBUF-1:0] wr_buf_r;
  row_t                        wr_row_r;
  logic                        wr_flip_a_r;
  logic                        wr_flip_b_r;

  // memories and read pipeline
  logic       [   N_CHBUF-1:0] ram_en;
  logic       [   N_CHBUF-1:0] ram_we;
  row_t                        ram_addr        [   N_CHBUF];
  logic       [ROW_W_BITS-1:0] ram_rdata       [   N_CHBUF];
  logic                        rd_valid1_r;
  chbuf_t                      rd_buf1_r;
  logic       [ROW_W_BITS-1:0] rd_row_code;
  logic                        rd_valid2_r;
  chbuf_t                      rd_buf2_r;
  logic       [ROW_W_BITS-1:0] rd_code2_r;
  sym_t       [  ROW_SYMS-1:0] rd_sym;
  logic       [  ROW_SYMS-1:0] rd_sec;
  logic       [  ROW_SYMS-1:0] rd_ded;
  sym_t       [  ROW_SYMS-1:0] rd_sym3_r;
  logic                        ecc_sec3_r;
  logic                        ecc_ded3_r;
  chbuf_t                      ecc_buf3_r;

  // index of a one-hot buffer or record set, narrowed by the caller
  function automatic int unsigned onehot_index(input logic [INDEX_MAX-1:0] onehot);
    int unsigned index;
    index = 0;
    for (int unsigned i = 0; i < INDEX_MAX; i++) begin
      if (onehot[i]) index = index | i;
    end
    return index;
  endfunction

  // oldest member of a set, by start order
  function automatic logic [REC_SLOTS-1:0] oldest(input logic [REC_SLOTS-1:0] members,
                                                  input logic [REC_SLOTS-1:0] older[REC_SLOTS]);
    logic [REC_SLOTS-1:0] pick;
    for (int r = 0; r < REC_SLOTS; r++) begin
      pick[r] = members[r];
      for (int other = 0; other < REC_SLOTS; other++) begin
        if (other != r && members[other] && older[other][r]) pick[r] = 1'b0;
      end
    end
    return pick;
  endfunction

  // buffer of a record set, none for a record that lost sync or was discarded
  function automatic logic [N_CHBUF-1:0] buf_of(input logic [REC_SLOTS-1:0] onehot,
                                                input logic [REC_SLOTS-1:0] lost,
                                                input logic [N_CHBUF-1:0] rec_buf[REC_SLOTS]);
    logic [N_CHBUF-1:0] owned;
    owned = '0;
    for (int r = 0; r < REC_SLOTS; r++) begin
      if (onehot[r] && !lost[r]) owned = owned | rec_buf[r];
    end
    return owned;
  endfunction

  always_comb begin
    for (int b = 0; b < N_CHBUF; b++) is_free[b] = (state_r[b] == BUF_FREE);
    is_fill = live_r & fill_r;
    is_open = live_r & ~committed_r;
  end

  // oldest filling, waiting and open records
  always_comb begin
    fill_oh = oldest(is_fill, older_r);
    head_oh = oldest(live_r, older_r);
    open_oh = oldest(is_open, older_r);
    fill_rec = rec_t'(onehot_index(INDEX_MAX'(fill_oh)));
    head_rec = rec_t'(onehot_index(INDEX_MAX'(head_oh)));
    open_rec = rec_t'(onehot_index(INDEX_MAX'(open_oh)));
    fill_buf_oh = buf_of(fill_oh, lost_r, rec_buf_r);
    head_buf_oh = buf_of(head_oh, lost_r, rec_buf_r);
    open_buf_oh = buf_of(open_oh, lost_r, rec_buf_r);
    lost_buf_oh = rec_buf_r[cur_rec_r];

    alloc_oh = '0;
    for (int b = N_CHBUF - 1; b >= 0; b--) begin
      if (is_free[b]) alloc_oh = N_CHBUF'(1) << b;
    end
    rec_alloc_oh = '0;
    for (int r = REC_SLOTS - 1; r >= 0; r--) begin
      if (!live_r[r]) rec_alloc_oh = REC_SLOTS'(1) << r;
    end
    alloc_rec = rec_t'(onehot_index(INDEX_MAX'(rec_alloc_oh)));
  end

  // A reservation in flight already counts against the free buffers, slots and waiting codewords.
  // The buffer of a codeword that lost sync or was discarded is free for the next first beat, and
  // a discarded codeword also leaves the waiting count at once, while its record keeps a slot until
  // its event has passed the compressor. A codeword that lost sync ahead of its pending take has
  // no buffer left when the take discards it.
  assign discard_free = i_cw_discard && !cur_lost_r;
  assign discard_counted = i_cw_discard && cur_counted_r;
  assign buf_ok = i_cw_lost || discard_free || (i_cw_start ? buf_spare_r : buf_free_r);
  assign accept_ok = i_cw_start ? accept_spare_r : (accept_free_r || discard_counted);
  assign slot_ok = i_cw_start ? slot_spare_r : slot_free_r;
  assign rec_ok = accept_ok && slot_ok;
  assign o_buf_free = buf_ok && rec_ok;

  assign o_rdy_valid = rdy_valid_r;
  assign o_rdy_buf = rdy_buf_r;
  assign o_rdy_desc = rdy_desc_r;
  assign o_rdy_ovf_count = rdy_ovf_r;
  assign o_rdy_sync_lost = rdy_lost_r;

  // row gathering
  always_comb begin
    wr_en = i_sym_valid && (gather_r == GATHER_W'(ROW_SYMS - 1));
    wr_last = wr_en && i_sym_cw_last;
    row_write = wr_en && (fill_buf_oh != '0);
  end

  // the symbol is registered ahead of the check-bit encoder and the row is written a cycle after
  // its last symbol, because the input port leaves too little of the cycle for the encoder
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      wr_pend_r  <= 1'b0;
    end else begin
      in_valid_r <= i_sym_valid;
      wr_pend_r  <= row_write;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_sym_valid) begin
      in_sym_r  <= i_sym;
      in_slot_r <= gather_r;
    end
    if (row_write) begin
      wr_buf_r <= fill_buf_oh;
      wr_row_r <= row_r;
      wr_flip_a_r <= inj_arm_r;
      wr_flip_b_r <= inj_arm_r && inj_double_r;
    end
  end

  apz_secded_enc #(
      .DATA_W(SYM_W),
      .CODE_W(CODE_W)
  ) u_enc (
      .i_data(in_sym_r),
      .o_code(sym_code)
  );

  always_comb begin
    wr_data[ROW_SYMS*CODE_W-1-:CODE_W] = sym_code;
    for (int q = 0; q < ROW_SYMS - 1; q++) wr_data[q*CODE_W+:CODE_W] = code_r[q];
    if (wr_flip_a_r) wr_data[INJ_BIT_A] = ~wr_data[INJ_BIT_A];
    if (wr_flip_b_r) wr_data[INJ_BIT_B] = ~wr_data[INJ_BIT_B];
  end

  // buffer and record states
  always_comb begin
    for (int b = 0; b < N_CHBUF; b++) state_nxt[b] = state_r[b];
    for (int r = 0; r < REC_SLOTS; r++) begin
      rec_buf_nxt[r] = rec_buf_r[r];
      older_nxt[r]   = older_r[r];
    end
    live_nxt = live_r;
    fill_nxt = fill_r;
    committed_nxt = committed_r;
    lost_nxt = lost_r;
    discarded_nxt = discarded_r;
    cur_rec_nxt = cur_rec_r;
    gather_nxt = gather_r;
    row_nxt = row_r;

    if (i_sym_valid) begin
      gather_nxt = gather_r + 1'b1;
      if (wr_en) row_nxt = row_r + 1'b1;
    end
    if (wr_last) begin
      for (int b = 0; b < N_CHBUF; b++) begin
        if (fill_buf_oh[b]) state_nxt[b] = BUF_HELD;
      end
      fill_nxt[fill_rec] = 1'b0;
      gather_nxt = '0;
      row_nxt = '0;
    end

    // the buffer goes back at once, and the record waits for its last symbols to drain
    if (i_cw_lost || discard_free) begin
      for (int b = 0; b < N_CHBUF; b++) begin
        if (lost_buf_oh[b]) state_nxt[b] = BUF_FREE;
      end
      lost_nxt[cur_rec_r] = 1'b1;
    end
    if (discard_counted) discarded_nxt[cur_rec_r] = 1'b1;

    if (i_ev_lost) begin
      fill_nxt[fill_rec] = 1'b0;
      gather_nxt = '0;
      row_nxt = '0;
    end

    if (i_ev_commit) committed_nxt[open_rec] = 1'b1;

    if (i_ev_discard) begin
      for (int b = 0; b < N_CHBUF; b++) begin
        if (open_buf_oh[b]) state_nxt[b] = BUF_FREE;
      end
      live_nxt[open_rec] = 1'b0;
      discarded_nxt[open_rec] = 1'b0;
      if (fill_r[open_rec] && open_oh == fill_oh) begin
        gather_nxt = '0;
        row_nxt = '0;
      end
    end

    if (o_rdy_valid && i_rdy_ready) begin
      for (int b = 0; b < N_CHBUF; b++) begin
        if (head_buf_oh[b]) state_nxt[b] = BUF_BOUND;
      end
      live_nxt[head_rec] = 1'b0;
    end

    if (i_rel_valid) state_nxt[i_rel_buf] = BUF_FREE;

    if (i_cw_start) begin
      for (int b = 0; b < N_CHBUF; b++) begin
        if (alloc_oh[b]) state_nxt[b] = BUF_FILL;
      end
      for (int r = 0; r < REC_SLOTS; r++) begin
        if (rec_alloc_oh[r]) begin
          live_nxt[r] = 1'b1;
          fill_nxt[r] = 1'b1;
          committed_nxt[r] = 1'b0;
          lost_nxt[r] = 1'b0;
          discarded_nxt[r] = 1'b0;
          rec_buf_nxt[r] = alloc_oh;
          older_nxt[r] = '0;
        end else begin
          older_nxt[r] = older_r[r] | (rec_alloc_oh & {REC_SLOTS{live_r[r]}});
        end
      end
      cur_rec_nxt = alloc_rec;
    end

    // the last reservation's flags are kept apart from its record, so that o_buf_free reads no
    // record array through cur_rec_r
    if (i_cw_start) begin
      cur_counted_nxt = 1'b1;
      cur_lost_nxt = 1'b0;
    end else begin
      cur_counted_nxt = cur_counted_r && live_nxt[cur_rec_r] && !i_cw_discard;
      cur_lost_nxt = cur_lost_r || i_cw_lost || i_cw_discard;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < N_CHBUF; b++) state_r[b] <= BUF_FREE;
      for (int r = 0; r < REC_SLOTS; r++) begin
        rec_buf_r[r] <= '0;
        older_r[r]   <= '0;
      end
      live_r <= '0;
      fill_r <= '0;
      committed_r <= '0;
      lost_r <= '0;
      discarded_r <= '0;
      cur_rec_r <= '0;
      cur_counted_r <= 1'b0;
      cur_lost_r <= 1'b0;
      gather_r <= '0;
      row_r <= '0;
      inj_arm_r <= 1'b0;
      inj_double_r <= 1'b0;
    end else begin
      for (int b = 0; b < N_CHBUF; b++) state_r[b] <= state_nxt[b];
      for (int r = 0; r < REC_SLOTS; r++) begin
        rec_buf_r[r] <= rec_buf_nxt[r];
        older_r[r]   <= older_nxt[r];
      end
      live_r <= live_nxt;
      fill_r <= fill_nxt;
      committed_r <= committed_nxt;
      lost_r <= lost_nxt;
      discarded_r <= discarded_nxt;
      cur_rec_r <= cur_rec_nxt;
      cur_counted_r <= cur_counted_nxt;
      cur_lost_r <= cur_lost_nxt;
      gather_r <= gather_nxt;
      row_r <= row_nxt;
      if (i_inj_arm) begin
        inj_arm_r <= 1'b1;
        inj_double_r <= i_inj_double;
      end else if (row_write) begin
        inj_arm_r <= 1'b0;
        inj_double_r <= 1'b0;
      end
    end
  end

  // record contents
  always_comb begin
    for (int r = 0; r < REC_SLOTS; r++) begin
      desc_nxt[r]   = desc_r[r];
      ovf_nxt[r]    = ovf_r[r];
      absent_nxt[r] = absent_r[r];
    end

    if (i_ev_commit) desc_nxt[open_rec] = i_ev_desc;
    if (i_cw_start) begin
      ovf_nxt[alloc_rec] = '0;
      absent_nxt[alloc_rec] = '0;
    end
    if (wr_last) ovf_nxt[fill_rec] = i_sym_ovf_count;
    if (wr_last || i_ev_lost) absent_nxt[fill_rec] = i_sym_absent;
  end

  always_ff @(posedge i_clk) begin
    if (in_valid_r && (in_slot_r != GATHER_W'(ROW_SYMS - 1))) code_r[in_slot_r] <= sym_code;
    for (int r = 0; r < REC_SLOTS; r++) begin
      desc_r[r]   <= desc_nxt[r];
      ovf_r[r]    <= ovf_nxt[r];
      absent_r[r] <= absent_nxt[r];
    end
  end

  // offer and free counts of the next state
  always_comb begin
    next_head_oh   = oldest(live_nxt, older_nxt);
    next_head_rec  = rec_t'(onehot_index(INDEX_MAX'(next_head_oh)));

    next_free_bufs = '0;
    for (int b = 0; b < N_CHBUF; b++) begin
      next_free_bufs = next_free_bufs + 2'(state_nxt[b] == BUF_FREE);
    end
    next_accepted   = '0;
    next_free_slots = '0;
    for (int r = 0; r < REC_SLOTS; r++) begin
      next_accepted   = next_accepted + REC_CNT_W'(live_nxt[r] && !discarded_nxt[r]);
      next_free_slots = next_free_slots + REC_CNT_W'(!live_nxt[r]);
    end
  end

  // the offer and the free counts behind o_buf_free are decoded a cycle early and leave from
  // registers, because the unit's registers take their clock late and the port delays refer to
  // the ideal edge
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rdy_valid_r    <= 1'b0;
      rdy_buf_r      <= '0;
      rdy_lost_r     <= 1'b0;
      buf_free_r     <= 1'b1;
      buf_spare_r    <= 1'b1;
      accept_free_r  <= 1'b1;
      accept_spare_r <= 1'b1;
      slot_free_r    <= 1'b1;
      slot_spare_r   <= 1'b1;
    end else begin
      rdy_valid_r    <= |(next_head_oh & committed_nxt & ~fill_nxt);
      rdy_buf_r      <= chbuf_t'(onehot_index(INDEX_MAX'(rec_buf_nxt[next_head_rec])));
      rdy_lost_r     <= lost_nxt[next_head_rec];
      buf_free_r     <= next_free_bufs >= 2'd1;
      buf_spare_r    <= next_free_bufs >= 2'd2;
      accept_free_r  <= next_accepted < REC_CNT_W'(N_CHREC);
      accept_spare_r <= next_accepted < REC_CNT_W'(N_CHREC - 1);
      slot_free_r    <= next_free_slots >= REC_CNT_W'(1);
      slot_spare_r   <= next_free_slots >= REC_CNT_W'(2);
    end
  end

  always_ff @(posedge i_clk) begin
    rdy_desc_r <= desc_nxt[next_head_rec];
    rdy_desc_r.absent <= absent_nxt[next_head_rec];
    rdy_ovf_r <= ovf_nxt[next_head_rec];
  end

  // one-port buffer memories
  for (genvar b = 0; b < N_CHBUF; b++) begin : g_buf
    always_comb begin
      ram_we[b]   = wr_pend_r && wr_buf_r[b];
      ram_en[b]   = ram_we[b] || (i_rd_valid && i_rd_buf == chbuf_t'(b));
      ram_addr[b] = ram_we[b] ? wr_row_r : i_rd_row;
    end

    apz_ram_1p #(
        .WIDTH(ROW_W_BITS),
        .DEPTH(ROWS)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (i_rst_n && ram_en[b]),
        .i_we   (ram_we[b]),
        .i_addr (ram_addr[b]),
        .i_wdata(wr_data),
        .o_rdata(ram_rdata[b])
    );
  end

  // read row of the selected buffer
  always_comb begin
    rd_row_code = ram_rdata[0];
    for (int b = 1; b < N_CHBUF; b++) begin
      if (rd_buf1_r == chbuf_t'(b)) rd_row_code = ram_rdata[b];
    end
  end

  // the row is registered ahead of the correction, because the macros take their clock late from
  // a tree of their own and their outputs leave too little of the cycle for the decoders
  always_ff @(posedge i_clk) begin
    if (rd_valid1_r) begin
      rd_code2_r <= rd_row_code;
      rd_buf2_r  <= rd_buf1_r;
    end
  end

  // read data, corrected
  for (genvar q = 0; q < ROW_SYMS; q++) begin : g_dec
    apz_secded_dec #(
        .DATA_W(SYM_W),
        .CODE_W(CODE_W)
    ) u_dec (
        .i_code(rd_code2_r[q*CODE_W+:CODE_W]),
        .o_data(rd_sym[q]),
        .o_sec (rd_sec[q]),
        .o_ded (rd_ded[q])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid1_r <= 1'b0;
      rd_valid2_r <= 1'b0;
      ecc_sec3_r  <= 1'b0;
      ecc_ded3_r  <= 1'b0;
    end else begin
      rd_valid1_r <= i_rd_valid;
      rd_valid2_r <= rd_valid1_r;
      ecc_sec3_r  <= rd_valid2_r && |rd_sec;
      ecc_ded3_r  <= rd_valid2_r && |rd_ded;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_valid) rd_buf1_r <= i_rd_buf;
    if (rd_valid2_r) begin
      rd_sym3_r  <= rd_sym;
      ecc_buf3_r <= rd_buf2_r;
    end
  end

  assign o_rd_sym  = rd_sym3_r;
  assign o_ecc_sec = ecc_sec3_r;
  assign o_ecc_ded = ecc_ded3_r;
  assign o_ecc_buf = ecc_buf3_r;

  if (!PARAMS_OK) begin : g_params
    $error("apz_chstore: build parameters out of range");
  end

  if (ROWS * ROW_SYMS != mode_symbols(MODE_M16)) begin : g_rows
    $error("apz_chstore: rows do not hold the longest codeword");
  end

`ifndef SYNTHESIS
  buf_state_e                 rd_buf_state;
  buf_state_e                 rel_buf_state;
  logic                       rdy_stall_r;
  chbuf_t                     rdy_buf_prev_r;
  desc_t                      rdy_desc_prev_r;
  logic                       rdy_lost_prev_r;
  logic                       open_committed;
  logic       [  N_CHBUF-1:0] is_bound;
  logic       [  N_CHBUF-1:0] is_fill_buf;
  logic       [  N_CHBUF-1:0] is_held_buf;
  logic       [  N_CHBUF-1:0] owned;
  logic       [  N_CHBUF-1:0] owned_twice;
  logic       [  N_CHBUF-1:0] owned_filling;
  logic       [REC_SLOTS-1:0] rec_buf_one;
  logic       [REC_SLOTS-1:0] draining;
  logic       [REC_SLOTS-1:0] discard_held_r;
  logic                       cur_live;
  logic                       cur_fill;
  logic                       cur_lost;
  logic                       cur_committed;
  logic                       cur_discarded;
  logic                       fill_lost;
  logic                       fill_discard_held;
  logic                       open_discarded;
  logic       [          1:0] free_count;
  logic       [REC_CNT_W-1:0] accepted_count;
  logic       [REC_CNT_W-1:0] discarded_count;
  logic       [REC_CNT_W-1:0] free_slot_count;
  logic                       head_valid;
  chbuf_t                     head_buf;
  desc_t                      head_desc;
  logic       [OVF_CNT_W-1:0] head_ovf;
  logic                       head_lost;

  always_comb begin
    for (int b = 0; b < N_CHBUF; b++) begin
      is_bound[b] = (state_r[b] == BUF_BOUND);
      is_fill_buf[b] = (state_r[b] == BUF_FILL);
      is_held_buf[b] = (state_r[b] == BUF_HELD);
    end
  end

  always_comb begin
    free_count = '0;
    for (int b = 0; b < N_CHBUF; b++) free_count = free_count + 2'(is_free[b]);
    accepted_count  = '0;
    discarded_count = '0;
    free_slot_count = '0;
    for (int r = 0; r < REC_SLOTS; r++) begin
      accepted_count  = accepted_count + REC_CNT_W'(live_r[r] && !discarded_r[r]);
      discarded_count = discarded_count + REC_CNT_W'(live_r[r] && discarded_r[r]);
      free_slot_count = free_slot_count + REC_CNT_W'(!live_r[r]);
    end
  end

  // offer decoded from the present records
  always_comb begin
    head_valid = |(head_oh & committed_r & ~fill_r);
    head_buf = chbuf_t'(onehot_index(INDEX_MAX'(rec_buf_r[head_rec])));
    head_desc = desc_r[head_rec];
    head_desc.absent = absent_r[head_rec];
    head_ovf = ovf_r[head_rec];
    head_lost = lost_r[head_rec];
  end

  // one-hot tests are written out, because the proofs read this module through yosys, which has
  // no $onehot

  // buffers owned by waiting records, each by one at most
  always_comb begin
    owned = '0;
    owned_twice = '0;
    owned_filling = '0;
    for (int r = 0; r < REC_SLOTS; r++) begin
      rec_buf_one[r] = (rec_buf_r[r] != '0) && ((rec_buf_r[r] & (rec_buf_r[r] - 1'b1)) == '0);
      draining[r] = live_r[r] && fill_r[r] && lost_r[r] && !discard_held_r[r];
      if (live_r[r] && !lost_r[r]) begin
        owned_twice = owned_twice | (owned & rec_buf_r[r]);
        owned = owned | rec_buf_r[r];
        if (fill_r[r]) owned_filling = owned_filling | rec_buf_r[r];
      end
    end
  end

  // array elements are read here, because yosys cannot read them inside an assertion
  assign rd_buf_state      = state_r[i_rd_buf];
  assign rel_buf_state     = state_r[i_rel_buf];
  assign open_committed    = committed_r[open_rec];
  assign cur_live          = live_r[cur_rec_r];
  assign cur_fill          = fill_r[cur_rec_r];
  assign cur_lost          = lost_r[cur_rec_r];
  assign cur_committed     = committed_r[cur_rec_r];
  assign cur_discarded     = discarded_r[cur_rec_r];
  assign fill_lost         = lost_r[fill_rec];
  assign fill_discard_held = discard_held_r[fill_rec];
  assign open_discarded    = discarded_r[open_rec];

  // records discarded while they held a buffer, told apart from those that lost sync before their
  // discard, because their last row may still come and they drain beside a codeword that lost sync
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discard_held_r <= '0;
    end else begin
      for (int r = 0; r < REC_SLOTS; r++) begin
        if (!live_nxt[r]) discard_held_r[r] <= 1'b0;
        else if (i_cw_discard && !lost_r[r] && cur_rec_r == rec_t'(r)) discard_held_r[r] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rdy_stall_r <= 1'b0;
    else rdy_stall_r <= o_rdy_valid && !i_rdy_ready;
    rdy_buf_prev_r  <= o_rdy_buf;
    rdy_desc_prev_r <= o_rdy_desc;
    rdy_lost_prev_r <= o_rdy_sync_lost;
  end

  // registered offer and free counts against the present records
  a_offer_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rdy_valid_r == head_valid) && (!rdy_valid_r || ((rdy_buf_r == head_buf) &&
      (rdy_desc_r == head_desc) && (rdy_ovf_r == head_ovf) && (rdy_lost_r == head_lost))))
  else $error("apz_chstore: registered offer differs from the oldest record");

  a_free_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (buf_free_r == (free_count >= 2'd1)) && (buf_spare_r == (free_count >= 2'd2)) &&
      (accept_free_r == (accepted_count < REC_CNT_W'(N_CHREC))) &&
      (accept_spare_r == (accepted_count < REC_CNT_W'(N_CHREC - 1))) &&
      (slot_free_r == (free_slot_count >= REC_CNT_W'(1))) &&
      (slot_spare_r == (free_slot_count >= REC_CNT_W'(2))))
  else $error("apz_chstore: registered free counts differ from the buffers and records");

  a_cur_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cur_counted_r == (cur_live && !cur_discarded)) && (cur_lost_r == cur_lost))
  else $error("apz_chstore: flags of the last reservation differ from its record");

  // reads only from bound buffers
  a_read_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_rd_valid || ((i_rd_buf < chbuf_t'(N_CHBUF)) && (rd_buf_state == BUF_BOUND)))
  else $error("apz_chstore: row read from a buffer that is not bound");

  a_read_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_rd_valid || (i_rd_row < row_t'(ROWS)))
  else $error("apz_chstore: row read past the buffer");

  a_release_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_rel_valid || ((i_rel_buf < chbuf_t'(N_CHBUF)) && (rel_buf_state == BUF_BOUND)))
  else $error("apz_chstore: release of a buffer that is not bound");

  a_rdy_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !rdy_stall_r || (o_rdy_valid && (o_rdy_buf == rdy_buf_prev_r) &&
      (o_rdy_desc == rdy_desc_prev_r) && (o_rdy_sync_lost == rdy_lost_prev_r)))
  else $error("apz_chstore: ready offer withdrawn or changed");

  a_start_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_cw_start || ((|is_free) && (free_slot_count != '0) &&
      (accepted_count < REC_CNT_W'(N_CHREC))))
  else $error("apz_chstore: reservation without a free buffer and record");

  a_sym_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_sym_valid || i_ev_lost) || (|is_fill))
  else $error("apz_chstore: symbol without a filling buffer");

  a_row_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !wr_en || (row_r < row_t'(ROWS)))
  else $error("apz_chstore: row write past the buffer");

  a_event_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_ev_commit || i_ev_discard) || (|is_open))
  else $error("apz_chstore: commit or discard without an open codeword");

  a_event_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_ev_commit && i_ev_discard))
  else $error("apz_chstore: commit and discard together");

  a_discard_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_ev_discard || !open_committed)
  else $error("apz_chstore: discard of a committed codeword");

  // one owner a buffer
  a_fill_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (fill_oh & (fill_oh - 1'b1)) == '0)
  else $error("apz_chstore: symbols for two buffers");

  a_offer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_rdy_valid || ((head_oh & committed_r & ~fill_r) == head_oh))
  else $error("apz_chstore: offer of a buffer that is not held");

  a_offer_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_rdy_valid || (head_oh & (head_oh - 1'b1)) == '0)
  else $error("apz_chstore: offer of two codewords");

  a_owned_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owned_twice == '0)
  else $error("apz_chstore: buffer owned by two waiting codewords");

  a_owned_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (owned == (is_fill_buf | is_held_buf)) && (owned_filling == is_fill_buf))
  else $error("apz_chstore: buffer state differs from the waiting codeword that owns it");

  // sync loss, the early indication and the event behind the compressor
  a_lost_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_cw_lost && i_cw_start))
  else $error("apz_chstore: sync loss and reservation together");

  a_lost_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_cw_lost || (cur_live && cur_fill && !cur_lost && ((lost_buf_oh & is_fill_buf) == lost_buf_oh)))
  else $error("apz_chstore: sync loss of a codeword that does not fill its own buffer");

  // a record index can leave the range only when the records do not fill the index width
  if (REC_SLOTS < (1 << REC_W)) begin : g_cur_range
    a_cur_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(cur_rec_r) < REC_SLOTS)
    else $error("apz_chstore: last reservation out of range");
  end

  a_lost_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_ev_lost || (fill_lost && !fill_discard_held))
  else $error("apz_chstore: sync-loss event for a codeword that kept its buffer or was discarded");

  // a discarded codeword may still get its last row, one that lost sync never does
  a_drain_no_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !wr_last || !fill_lost || fill_discard_held)
  else $error("apz_chstore: last row of a codeword that lost sync");

  a_drain_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (draining & (draining - 1'b1)) == '0)
  else $error("apz_chstore: two codewords draining after a sync loss");

  // discard, the early indication straight from the ingest
  a_discard_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_cw_discard && (i_cw_start || i_cw_lost)))
  else $error("apz_chstore: discard together with a reservation or a sync loss");

  a_discard_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_cw_discard || (cur_live && !cur_committed &&
      (cur_lost || ((lost_buf_oh & (is_fill_buf | is_held_buf)) == lost_buf_oh))))
  else $error("apz_chstore: discard of a codeword that holds another buffer");

  a_commit_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_ev_commit || !open_discarded)
  else $error("apz_chstore: commit of a discarded codeword");

  a_discard_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_ev_discard || open_discarded)
  else $error("apz_chstore: discard event for a codeword that was not discarded");

  a_discard_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_cw_discard || !cur_discarded)
  else $error("apz_chstore: second discard of a codeword");

  // waiting and discarded record limits
  a_accept_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accepted_count <= REC_CNT_W'(N_CHREC))
  else $error("apz_chstore: more waiting codewords than N_CHREC");

  a_discard_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    discarded_count <= REC_CNT_W'(N_CHDISCARD))
  else $error("apz_chstore: more discarded codewords draining than slots for them");

  a_slot_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !accept_ok || slot_ok)
  else $error("apz_chstore: room among the accepted codewords without a free record slot");

  for (genvar r = 0; r < REC_SLOTS; r++) begin : g_rec
    a_rec_buf :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !live_r[r] || rec_buf_one[r])
    else $error("apz_chstore: waiting codeword without one buffer");
  end

  for (genvar b = 0; b < N_CHBUF; b++) begin : g_check
    a_bound_alone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !is_bound[b] || !owned[b])
    else $error("apz_chstore: bound buffer still owned by a waiting codeword");

    a_write_fill :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(row_write && fill_buf_oh[b]) || is_fill_buf[b])
    else $error("apz_chstore: symbol written into a buffer that is not filling");

    a_write_unbound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !ram_we[b] || !is_bound[b])
    else $error("apz_chstore: delayed row write into a bound buffer");

    a_read_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(ram_we[b] && i_rd_valid && (i_rd_buf == chbuf_t'(b))))
    else $error("apz_chstore: read and write on one buffer");
  end
`endif

endmodule
