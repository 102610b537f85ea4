module apz_decbuf
  import apz_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // decisions from the outer siso
    input logic                  i_dec_valid,
    input decbuf_t               i_dec_buf,
    input step_t                 i_dec_step,
    input logic    [N_OUTER-1:0] i_dec_bits,
    input logic    [N_OUTER-1:0] i_dec_use,
    input rate_e                 i_rate,
    input logic                  i_pass_start,

    // crc of the pass
    output logic    o_crc_valid,
    output logic    o_crc_ok,
    output decbuf_t o_crc_buf,
    output logic    o_idle,

    // dma read port
    input  logic                     i_rd_valid,
    input  decbuf_t                  i_rd_buf,
    input  logic    [DEC_ADDR_W-1:0] i_rd_word,
    output logic    [DEC_WORD_W-1:0] o_rd_data
);

  localparam int unsigned WIN_W = $clog2(WIN_LEN);
  localparam int unsigned WORD_BIT_W = $clog2(DEC_WORD_W);
  localparam int unsigned L12 = (T_RATE12 + N_OUTER - 1) / N_OUTER;
  localparam int unsigned L23 = (T_RATE23 + N_OUTER - 1) / N_OUTER;
  localparam int unsigned NWIN12 = (L12 + WIN_LEN - 1) / WIN_LEN;
  localparam int unsigned NWIN23 = (L23 + WIN_LEN - 1) / WIN_LEN;
  localparam int unsigned LASTLEN12 = L12 - WIN_LEN * (NWIN12 - 1);
  localparam int unsigned LASTLEN23 = L23 - WIN_LEN * (NWIN23 - 1);
  localparam int unsigned HALF_ROWS = (DEC_WORDS + 1) / 2;
  localparam int unsigned ROW_AW = $clog2(HALF_ROWS);
  localparam int unsigned ENG_W = (N_OUTER > 1) ? $clog2(N_OUTER) : 1;
  localparam int unsigned QDEPTH = 2;

  // crc bits in the last window of the last engine, which stop before the tail
  localparam int unsigned CRCLEN12 = T_RATE12 - TAIL_BITS - (N_OUTER - 1) * L12 - WIN_LEN * (NWIN12 - 1);
  localparam int unsigned CRCLEN23 = T_RATE23 - TAIL_BITS - (N_OUTER - 1) * L23 - WIN_LEN * (NWIN23 - 1);

  typedef logic [WIN_LEN-1:0] chunk_t;
  typedef logic [31:0][31:0] gf_matrix_t;

  // columns of the multiply by x^n mod the crc polynomial
  function automatic logic [31:0] times_x(input logic [31:0] v);
    return v[31] ? ({v[30:0], 1'b0} ^ CRC_POLY) : {v[30:0], 1'b0};
  endfunction

  function automatic gf_matrix_t xpow_matrix(input int unsigned n);
    gf_matrix_t m;
    logic [31:0] v;
    v = 32'd1;
    for (int unsigned i = 0; i < n; i++) v = times_x(v);
    for (int k = 0; k < 32; k++) begin
      m[k] = v;
      v    = times_x(v);
    end
    return m;
  endfunction

  function automatic logic [31:0] gf_mul(input gf_matrix_t m, input logic [31:0] v);
    logic [31:0] r;
    r = '0;
    for (int k = 0; k < 32; k++) if (v[k]) r = r ^ m[k];
    return r;
  endfunction

  function automatic logic [31:0] preset_term(input int unsigned n);
    return gf_mul(xpow_matrix(n), CRC_INIT);
  endfunction

  // each engine's segment is checked as if padded to whole windows with zeros, and the
  // segments are joined by a multiply by x^L, with the preset folded into one constant
  localparam gf_matrix_t JOIN12 = xpow_matrix(L12);
  localparam gf_matrix_t JOIN23 = xpow_matrix(L23);
  localparam logic [31:0] PRESET12 = preset_term(N_OUTER * L12 + WIN_LEN * NWIN12 - L12);
  localparam logic [31:0] PRESET23 = preset_term(N_OUTER * L23 + WIN_LEN * NWIN23 - L23);

  function automatic step_t engine_base(input rate_e rate, input int unsigned e);
    return step_t'(((rate == RATE_2_3) ? L23 : L12) * e);
  endfunction

  // window accumulation, steps arrive descending inside a window
  chunk_t       [     N_OUTER-1:0]             acc_r;
  chunk_entry_t [     N_OUTER-1:0][QDEPTH-1:0] queue_r;
  logic         [     N_OUTER-1:0][QDEPTH-1:0] queue_valid_r;
  logic         [     N_OUTER-1:0]             push;
  chunk_entry_t [     N_OUTER-1:0]             push_entry;
  logic         [     N_OUTER-1:0]             pop;
  logic         [       WIN_W-1:0]             offset;
  logic         [STEP_W-WIN_W-1:0]             window;

  assign offset = i_dec_step[WIN_W-1:0];
  assign window = i_dec_step[STEP_W-1:WIN_W];

  always_comb begin
    for (int e = 0; e < N_OUTER; e++) begin
      chunk_t merged;
      merged = acc_r[e];
      merged[offset] = i_dec_bits[e] && i_dec_use[e];
      push[e] = i_dec_valid && (offset == '0);
      push_entry[e].data = merged;
      push_entry[e].start = engine_base(i_rate, e) + {window, {WIN_W{1'b0}}};
      push_entry[e].first = window == '0;
      push_entry[e].last = (i_rate == RATE_2_3) ? (window == (STEP_W - WIN_W)'(NWIN23 - 1)) :
          (window == (STEP_W - WIN_W)'(NWIN12 - 1));
      push_entry[e].rate = i_rate;
      push_entry[e].buf_id = i_dec_buf;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < N_OUTER; e++) begin
      if (i_dec_valid) begin
        if (push[e]) acc_r[e] <= '0;
        else acc_r[e][offset] <= i_dec_bits[e] && i_dec_use[e];
      end
    end
  end

  // two-entry queue per engine
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_valid_r <= '0;
    end else begin
      for (int e = 0; e < N_OUTER; e++) begin
        logic [QDEPTH-1:0] valid;
        valid = queue_valid_r[e];
        if (pop[e]) begin
          valid = {1'b0, valid[QDEPTH-1:1]};
          queue_r[e][0] <= queue_r[e][1];
        end
        if (push[e]) begin
          if (!valid[0]) queue_r[e][0] <= push_entry[e];
          else queue_r[e][1] <= push_entry[e];
          valid = {valid[QDEPTH-2:0], 1'b1};
        end
        queue_valid_r[e] <= valid;
      end
    end
  end

  // one chunk a cycle, lowest engine first, so the last windows are joined in engine order
  logic                     sel_valid;
  logic         [ENG_W-1:0] sel_engine;
  chunk_entry_t             sel_entry;

  always_comb begin
    sel_valid  = 1'b0;
    sel_engine = '0;
    for (int e = N_OUTER - 1; e >= 0; e--) begin
      if (queue_valid_r[e][0]) begin
        sel_valid  = 1'b1;
        sel_engine = ENG_W'(e);
      end
    end
    sel_entry = queue_r[sel_engine][0];
    pop = '0;
    pop[sel_engine] = sel_valid;
  end

  // per-engine crc of its padded segment, zero preset at the first window
  logic   [N_OUTER-1:0][31:0] seg_crc_r;
  logic   [       31:0]       join_r;
  logic   [       31:0]       chunk_crc_in;
  logic   [       31:0]       chunk_crc;
  chunk_t                     crc_data;
  logic   [WIN_LEN-1:0]       crc_keep;
  logic   [       31:0]       join_next;
  logic                       last_engine;

  assign last_engine = sel_engine == ENG_W'(N_OUTER - 1);

  always_comb begin
    crc_keep = '1;
    if (last_engine && sel_entry.last) begin
      crc_keep = (sel_entry.rate == RATE_2_3) ? WIN_LEN'((64'(1) << CRCLEN23) - 1) :
          WIN_LEN'((64'(1) << CRCLEN12) - 1);
    end
    // the step-first bit leads the crc input
    for (int i = 0; i < WIN_LEN; i++) crc_data[WIN_LEN-1-i] = sel_entry.data[i] && crc_keep[i];
    chunk_crc_in = sel_entry.first ? '0 : seg_crc_r[sel_engine];
  end

  apz_crc32_step #(
      .BITS(WIN_LEN)
  ) u_crc_step (
      .i_crc (chunk_crc_in),
      .i_data(crc_data),
      .o_crc (chunk_crc)
  );

  always_comb begin
    if (sel_engine == '0) join_next = chunk_crc;
    else if (sel_entry.rate == RATE_2_3) join_next = gf_mul(JOIN23, join_r) ^ chunk_crc;
    else join_next = gf_mul(JOIN12, join_r) ^ chunk_crc;
  end

  always_ff @(posedge i_clk) begin
    if (sel_valid) seg_crc_r[sel_engine] <= chunk_crc;
    if (sel_valid && sel_entry.last) join_r <= join_next;
  end

  decbuf_t crc_buf_r;
  logic crc_ok_r;
  logic crc_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crc_valid_r <= 1'b0;
      crc_ok_r    <= 1'b0;
      crc_buf_r   <= '0;
    end else begin
      crc_valid_r <= sel_valid && sel_entry.last && last_engine;
      if (sel_valid && sel_entry.last && last_engine) begin
        crc_ok_r  <= join_next == ((sel_entry.rate == RATE_2_3) ? PRESET23 : PRESET12);
        crc_buf_r <= sel_entry.buf_id;
      end
    end
  end

  assign o_crc_buf = crc_buf_r;
  assign o_crc_ok = crc_ok_r;
  assign o_crc_valid = crc_valid_r;

  // write stage, one or two 128-bit words in the even and odd halves
  logic    wr_valid_r;
  chunk_t  wr_data_r;
  step_t   wr_start_r;
  logic    wr_last_r;
  rate_e   wr_rate_r;
  decbuf_t wr_buf_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wr_valid_r <= 1'b0;
    else wr_valid_r <= sel_valid;
    wr_data_r  <= sel_entry.data;
    wr_start_r <= sel_entry.start;
    wr_last_r  <= sel_entry.last;
    wr_rate_r  <= sel_entry.rate;
    wr_buf_r   <= sel_entry.buf_id;
  end

  logic [2*DEC_WORD_W-1:0] wr_wide;
  logic [2*DEC_WORD_W-1:0] wr_wide_mask;
  logic [     WIN_LEN-1:0] wr_len_mask;
  logic [  DEC_ADDR_W-1:0] wr_word;
  logic [  DEC_ADDR_W-1:0] wr_word_next;
  logic [      ROW_AW-1:0] even_row;
  logic [      ROW_AW-1:0] odd_row;
  logic [  DEC_WORD_W-1:0] even_data;
  logic [  DEC_WORD_W-1:0] odd_data;
  logic [  DEC_WORD_W-1:0] even_mask;
  logic [  DEC_WORD_W-1:0] odd_mask;

  always_comb begin
    wr_len_mask = '1;
    if (wr_last_r) begin
      wr_len_mask = (wr_rate_r == RATE_2_3) ? WIN_LEN'((64'(1) << LASTLEN23) - 1) :
          WIN_LEN'((64'(1) << LASTLEN12) - 1);
    end
    wr_wide = (2 * DEC_WORD_W)'(wr_data_r) << wr_start_r[WORD_BIT_W-1:0];
    wr_wide_mask = (2 * DEC_WORD_W)'(wr_len_mask) << wr_start_r[WORD_BIT_W-1:0];
    wr_word = DEC_ADDR_W'(wr_start_r >> WORD_BIT_W);
    wr_word_next = wr_word + 1'b1;
    if (!wr_word[0]) begin
      even_row  = ROW_AW'(wr_word >> 1);
      odd_row   = ROW_AW'(wr_word >> 1);
      even_data = wr_wide[DEC_WORD_W-1:0];
      even_mask = wr_wide_mask[DEC_WORD_W-1:0];
      odd_data  = wr_wide[2*DEC_WORD_W-1:DEC_WORD_W];
      odd_mask  = wr_wide_mask[2*DEC_WORD_W-1:DEC_WORD_W];
    end else begin
      odd_row   = ROW_AW'(wr_word >> 1);
      even_row  = ROW_AW'(wr_word_next >> 1);
      odd_data  = wr_wide[DEC_WORD_W-1:0];
      odd_mask  = wr_wide_mask[DEC_WORD_W-1:0];
      even_data = wr_wide[2*DEC_WORD_W-1:DEC_WORD_W];
      even_mask = wr_wide_mask[2*DEC_WORD_W-1:DEC_WORD_W];
    end
  end

  // buffers in step order inside a word, each byte reversed on read
  logic    [N_DECBUF-1:0][1:0][DEC_WORD_W-1:0] ram_rdata;
  decbuf_t                                     rd_buf_r;
  logic                                        rd_odd_r;

  for (genvar d = 0; d < N_DECBUF; d++) begin : g_buf
    logic sel;
    logic rd_sel;
    assign sel    = i_rst_n && wr_valid_r && (wr_buf_r == decbuf_t'(d));
    assign rd_sel = i_rst_n && i_rd_valid && (i_rd_buf == decbuf_t'(d));

    apz_ram_1r1w #(
        .WIDTH(DEC_WORD_W),
        .DEPTH(HALF_ROWS)
    ) u_even (
        .i_clk  (i_clk),
        .i_re   (i_rst_n && rd_sel && !i_rd_word[0]),
        .i_raddr(ROW_AW'(i_rd_word >> 1)),
        .o_rdata(ram_rdata[d][0]),
        .i_we   (i_rst_n && sel && (even_mask != '0)),
        .i_waddr(even_row),
        .i_wdata(even_data),
        .i_wmask(even_mask)
    );

    apz_ram_1r1w #(
        .WIDTH(DEC_WORD_W),
        .DEPTH(HALF_ROWS)
    ) u_odd (
        .i_clk  (i_clk),
        .i_re   (i_rst_n && rd_sel && i_rd_word[0]),
        .i_raddr(ROW_AW'(i_rd_word >> 1)),
        .o_rdata(ram_rdata[d][1]),
        .i_we   (i_rst_n && sel && (odd_mask != '0)),
        .i_waddr(odd_row),
        .i_wdata(odd_data),
        .i_wmask(odd_mask)
    );
  end

  logic [DEC_WORD_W-1:0] rd_data_r;

  always_ff @(posedge i_clk) begin
    rd_buf_r <= i_rd_buf;
    rd_odd_r <= i_rd_word[0];
    for (int s = 0; s < DEC_WORD_W; s++) rd_data_r[s^7] <= ram_rdata[rd_buf_r][rd_odd_r][s];
  end

  assign o_rd_data = rd_data_r;

  assign o_idle = (queue_valid_r == '0) && !wr_valid_r;

`ifndef SYNTHESIS
  logic  [  ENG_W-1:0] join_expect_r;
  logic  [N_OUTER-1:0] queue_full;
  logic                inside_window_r;
  step_t               last_step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      join_expect_r   <= '0;
      inside_window_r <= 1'b0;
      last_step_r     <= '0;
    end else begin
      if (sel_valid && sel_entry.last) join_expect_r <= last_engine ? '0 : sel_engine + 1'b1;
      if (i_pass_start) inside_window_r <= 1'b0;
      else if (i_dec_valid) inside_window_r <= offset != '0;
      if (i_dec_valid) last_step_r <= i_dec_step;
    end
  end

  always_comb begin
    for (int e = 0; e < N_OUTER; e++) queue_full[e] = queue_valid_r[e][QDEPTH-1];
  end

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (push & queue_full & ~pop) == '0)
  else $error("apz_decbuf: decision window queue overflow");

  a_join_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sel_valid && sel_entry.last |-> sel_engine == join_expect_r)
  else $error("apz_decbuf: last windows joined out of engine order");

  a_descending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dec_valid && inside_window_r && !i_pass_start |-> i_dec_step == last_step_r - 1'b1)
  else $error("apz_decbuf: decisions not descending inside a window");

  a_word_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_valid_r |-> int'(wr_word) < DEC_WORDS)
  else $error("apz_decbuf: decision word out of range");
`endif

  if (!PARAMS_OK) begin : g_params
    $error("apz_decbuf: illegal build parameters");
  end

endmodule
