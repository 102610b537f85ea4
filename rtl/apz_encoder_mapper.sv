module apz_encoder_mapper
  import apz_pkg::*;
#(
    localparam int unsigned BANKS  = ENC_BANKS,
    localparam int unsigned ROW_AW = ENC_ROW_AW,
    localparam int unsigned BANK_W = 1 << ENC_BIT_AW
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dp_rst_n,
    input logic i_soft_busy,

    // interleave buffer, read side
    input  logic                            i_rd_full,
    input  mode_e                           i_rd_mode,
    input  count_t                          i_rd_pulse,
    input  logic                            i_rd_len_err,
    output logic                            o_rd_valid,
    output logic   [ROW_AW-1:0]             o_rd_row,
    input  logic   [ BANKS-1:0][BANK_W-1:0] i_rd_data,
    output logic                            o_release,

    // slot stream
    output logic              o_tx_tvalid,
    input  logic              i_tx_tready,
    output logic [BEAT_W-1:0] o_tx_tdata,
    output logic              o_tx_tlast,

    // counter events
    output logic o_ev_frame,
    output logic o_ev_len_err
);

  localparam int unsigned ENTRIES = N_CODED / BANKS;
  localparam int unsigned LAST_ROW = (ENTRIES - 1) / BANK_W;
  localparam int unsigned ROW_PAIRS = BANK_W / 2;
  localparam int unsigned LAST_PAIRS = (ENTRIES - LAST_ROW * BANK_W) / 2;
  localparam int unsigned PAIR_W = $clog2(ROW_PAIRS + 1);
  localparam int unsigned QUEUE_W = 24;
  localparam int unsigned QUEUE_CW = $clog2(QUEUE_W + 1);
  localparam int unsigned PUSH_LIMIT = QUEUE_W - 8;
  localparam int unsigned HEAD_W = 7;
  localparam int unsigned SYM_CW = 12;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned MARKER_IDX_W = $clog2(MARKER_SYMS);

  // frame sequence
  mapper_seq_e                               seq_r;
  mode_e                                     seq_mode_r;
  count_t                                    seq_pulse_r;
  logic                                      seq_len_err_r;
  logic         [    SYM_CW-1:0]             seq_count_r;
  logic         [    SYM_CW-1:0]             data_last;
  logic         [           2:0]             width;
  logic                                      acc_r;

  // row fetch
  logic                                      fetch_on_r;
  logic         [    ROW_AW-1:0]             fetch_row_r;
  logic                                      pending_r;
  logic                                      pending_last_r;
  logic         [    PAIR_W-1:0]             pairs_r;
  logic         [     BANKS-1:0][BANK_W-1:0] row_r;
  logic                                      issue;
  logic                                      push;
  logic         [           7:0]             push_data;

  // inner bit queue, oldest bit in the top position
  logic         [   QUEUE_W-1:0]             queue_r;
  logic         [  QUEUE_CW-1:0]             queue_count_r;
  logic         [   QUEUE_W-1:0]             queue_shift;
  logic         [  QUEUE_CW-1:0]             queue_mid;
  logic         [  QUEUE_CW-1:0]             pop;

  // symbol formation
  logic         [    HEAD_W-1:0]             head;
  logic         [    HEAD_W-1:0]             prefix;
  logic         [    HEAD_W-1:0]             label;
  logic         [    HEAD_W-2:0]             gray;
  logic         [    HEAD_W-2:0]             half;
  logic         [    HEAD_W-1:0]             data_slot;
  logic                                      acc_nxt;

  // symbol register
  logic                                      sym_valid_r;
  slot_t                                     sym_slot_r;
  logic         [BEAT_IDX_W-1:0]             sym_beat_r;
  logic         [BEAT_IDX_W-1:0]             sym_beats_r;
  logic                                      sym_last_r;
  count_t                                    sym_pulse_r;
  logic                                      sym_len_err_r;
  logic                                      sym_ready;
  logic                                      sym_load;
  slot_t                                     load_slot;
  mode_e                                     load_mode;
  count_t                                    load_pulse;
  logic                                      load_len_err;
  logic                                      load_last;
  logic                                      frame_start;
  logic                                      marker_load;
  logic                                      data_load;

  // beats
  logic                                      beat_fire;
  logic                                      sym_consume;
  mapper_beat_t                              beat;
  logic                                      skid_valid_r;
  mapper_beat_t                              skid_r;
  logic                                      tx_space;
  logic                                      tx_load;
  mapper_beat_t                              tx_next;
  logic                                      tx_len_err_r;

  // row fetch, the half is released as soon as its last row is loaded
  always_comb begin
    issue = fetch_on_r && !pending_r && (pairs_r == '0);
    o_rd_valid = issue;
    o_rd_row = fetch_row_r;
    o_release = pending_r && pending_last_r;
    push = (pairs_r != '0) && (queue_count_r <= QUEUE_CW'(PUSH_LIMIT));
    push_data = {
      row_r[0][0],
      row_r[1][0],
      row_r[2][0],
      row_r[3][0],
      row_r[0][1],
      row_r[1][1],
      row_r[2][1],
      row_r[3][1]
    };
  end

  always_ff @(posedge i_clk) begin
    if (!i_dp_rst_n) begin
      fetch_on_r <= 1'b0;
      fetch_row_r <= '0;
      pending_r <= 1'b0;
      pending_last_r <= 1'b0;
      pairs_r <= '0;
    end else begin
      if (frame_start) begin
        fetch_on_r  <= 1'b1;
        fetch_row_r <= '0;
      end else if (issue) begin
        fetch_row_r <= fetch_row_r + ROW_AW'(1);
        if (fetch_row_r == ROW_AW'(LAST_ROW)) fetch_on_r <= 1'b0;
      end

      pending_r <= issue;
      pending_last_r <= issue && (fetch_row_r == ROW_AW'(LAST_ROW));

      if (pending_r) begin
        pairs_r <= pending_last_r ? PAIR_W'(LAST_PAIRS) : PAIR_W'(ROW_PAIRS);
      end else if (push) begin
        pairs_r <= pairs_r - PAIR_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pending_r) begin
      row_r <= i_rd_data;
    end else if (push) begin
      for (int j = 0; j < BANKS; j++) row_r[j] <= row_r[j] >> 2;
    end
  end

  // inner bit queue
  assign width = 3'(mode_bits(seq_mode_r));

  always_comb begin
    pop = data_load ? QUEUE_CW'(width) : '0;
    queue_shift = queue_r << pop;
    queue_mid = queue_count_r - pop;
  end

  always_ff @(posedge i_clk) begin
    if (!i_dp_rst_n) begin
      queue_r <= '0;
      queue_count_r <= '0;
    end else if (push) begin
      queue_r <= queue_shift | ({push_data, (QUEUE_W - 8)'(0)} >> queue_mid);
      queue_count_r <= queue_mid + QUEUE_CW'(8);
    end else begin
      queue_r <= queue_shift;
      queue_count_r <= queue_mid;
    end
  end

  // accumulator and inverse anti-gray label
  always_comb begin
    head = queue_r[QUEUE_W-1-:HEAD_W];
    for (int i = 0; i < HEAD_W; i++) prefix[i] = acc_r ^ (^(head >> i));
    acc_nxt = prefix[HEAD_W-int'(width)];
    label = prefix >> (HEAD_W - int'(width));

    // odd slots carry the complement of the even label, whose top bit is 0
    gray = (HEAD_W - 1)'(label ^ (prefix[HEAD_W-1] ? HEAD_W'((1 << width) - 1) : '0));
    for (int k = 0; k < HEAD_W - 1; k++) half[k] = ^(gray >> k);
    data_slot = {half, prefix[HEAD_W-1]};
  end

  // symbol sequence
  always_comb begin
    data_last = SYM_CW'(mode_symbols(seq_mode_r) - 1);
    sym_ready = !sym_valid_r || sym_consume;
    frame_start = (seq_r == SEQ_IDLE) && i_rd_full && sym_ready;
    marker_load = (seq_r == SEQ_MARKER) && sym_ready;
    data_load = (seq_r == SEQ_DATA) && sym_ready && (queue_count_r >= QUEUE_CW'(width));
    sym_load = frame_start || marker_load || data_load;

    if (frame_start) begin
      load_mode = i_rd_mode;
      load_pulse = i_rd_pulse;
      load_len_err = i_rd_len_err;
    end else begin
      load_mode = seq_mode_r;
      load_pulse = seq_pulse_r;
      load_len_err = seq_len_err_r;
    end

    if (frame_start) load_slot = marker_slot(i_rd_mode, 0);
    else if (marker_load) load_slot = marker_slot(seq_mode_r, int'(seq_count_r[MARKER_IDX_W-1:0]));
    else load_slot = data_slot;
    load_last = data_load && (seq_count_r == data_last);
  end

  always_ff @(posedge i_clk) begin
    if (!i_dp_rst_n) begin
      seq_r <= SEQ_IDLE;
      seq_count_r <= '0;
      acc_r <= 1'b0;
    end else begin
      if (frame_start) begin
        seq_r <= SEQ_MARKER;
        seq_count_r <= SYM_CW'(1);
        acc_r <= 1'b0;
      end else if (marker_load) begin
        if (seq_count_r == SYM_CW'(MARKER_SYMS - 1)) begin
          seq_r <= SEQ_DATA;
          seq_count_r <= '0;
        end else begin
          seq_count_r <= seq_count_r + SYM_CW'(1);
        end
      end else if (data_load) begin
        acc_r <= acc_nxt;
        seq_count_r <= seq_count_r + SYM_CW'(1);
        if (load_last) seq_r <= SEQ_IDLE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (frame_start) begin
      seq_mode_r <= i_rd_mode;
      seq_pulse_r <= i_rd_pulse;
      seq_len_err_r <= i_rd_len_err;
    end
  end

  // symbol register
  always_ff @(posedge i_clk) begin
    if (!i_dp_rst_n) begin
      sym_valid_r <= 1'b0;
      sym_beat_r  <= '0;
    end else if (sym_load) begin
      sym_valid_r <= 1'b1;
      sym_beat_r  <= '0;
    end else if (sym_consume) begin
      sym_valid_r <= 1'b0;
    end else if (beat_fire) begin
      sym_beat_r <= sym_beat_r + BEAT_IDX_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (sym_load) begin
      sym_slot_r <= load_slot;
      sym_beats_r <= BEAT_IDX_W'(mode_beats_per_symbol(load_mode) - 1);
      sym_last_r <= load_last;
      sym_pulse_r <= load_pulse;
      sym_len_err_r <= load_len_err;
    end
  end

  always_comb begin
    beat_fire   = sym_valid_r && !skid_valid_r;
    sym_consume = beat_fire && (sym_beat_r == sym_beats_r);
    for (int i = 0; i < LANES; i++) begin
      beat.data[COUNT_W*i+:COUNT_W] =
          ((sym_beat_r == sym_slot_r[SLOT_W-1:LANE_W]) && (sym_slot_r[LANE_W-1:0] == LANE_W'(i))) ?
          sym_pulse_r : '0;
    end
    beat.last = sym_last_r && (sym_beat_r == sym_beats_r);
    beat.len_err = sym_len_err_r;
  end

  logic tx_tlast_r;
  logic tx_tvalid_r;

  // skid, filled only while the output is stalled, with no new beat loaded in a soft reset
  always_comb begin
    tx_space = !tx_tvalid_r || i_tx_tready;
    tx_load  = i_dp_rst_n && !i_soft_busy && tx_space && (skid_valid_r || beat_fire);
    tx_next  = skid_valid_r ? skid_r : beat;
  end

  always_ff @(posedge i_clk) begin
    if (!i_dp_rst_n) begin
      skid_valid_r <= 1'b0;
    end else if (tx_load) begin
      skid_valid_r <= 1'b0;
    end else if (beat_fire) begin
      skid_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_fire && !tx_load) skid_r <= beat;
  end

  // output register, cleared by a soft reset only after its handshake
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_tvalid_r <= 1'b0;
      tx_tlast_r  <= 1'b0;
    end else if (tx_load) begin
      tx_tvalid_r <= 1'b1;
      tx_tlast_r  <= tx_next.last;
    end else if (i_tx_tready) begin
      tx_tvalid_r <= 1'b0;
    end
  end

  assign o_tx_tlast  = tx_tlast_r;
  assign o_tx_tvalid = tx_tvalid_r;

  logic [BEAT_W-1:0] tx_tdata_r;

  always_ff @(posedge i_clk) begin
    if (tx_load) begin
      tx_tdata_r   <= tx_next.data;
      tx_len_err_r <= tx_next.len_err;
    end
  end

  assign o_tx_tdata = tx_tdata_r;

  logic ev_frame_r;
  logic ev_len_err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_frame_r   <= 1'b0;
      ev_len_err_r <= 1'b0;
    end else begin
      ev_frame_r   <= tx_tvalid_r && i_tx_tready && tx_tlast_r;
      ev_len_err_r <= tx_tvalid_r && i_tx_tready && tx_tlast_r && tx_len_err_r;
    end
  end

  assign o_ev_frame   = ev_frame_r;
  assign o_ev_len_err = ev_len_err_r;

  // assertions
`ifndef SYNTHESIS
  if (!PARAMS_OK) begin : g_params
    $error("apz_encoder_mapper: build parameters out of range");
  end

  tx_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tx_tvalid_r && !i_tx_tready |=> tx_tvalid_r);

  tx_data_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tx_tvalid_r && !i_tx_tready |=> $stable(
      tx_tdata_r
  ) && $stable(
      tx_tlast_r
  ));

  skid_only_when_stalled :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n) skid_valid_r |-> tx_tvalid_r || i_soft_busy);

  queue_in_range :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n) queue_count_r <= QUEUE_CW'(QUEUE_W));

  pairs_in_range :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n) pairs_r <= PAIR_W'(ROW_PAIRS));

  fetch_in_range :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n)
    fetch_on_r |-> (fetch_row_r <= ROW_AW'(LAST_ROW)));

  marker_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n)
    (seq_r == SEQ_MARKER) |-> (seq_count_r < SYM_CW'(MARKER_SYMS)));

  data_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n)
    (seq_r == SEQ_DATA) |-> (seq_count_r <= data_last));

  beat_in_range :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n)
    sym_valid_r |-> (sym_beat_r <= sym_beats_r));

  reads_only_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n)
    issue |-> (seq_r != SEQ_IDLE) && i_rd_full);

  codeword_drains_exactly :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n)
    load_last |-> (queue_count_r == QUEUE_CW'(width)) && (pairs_r == '0) && !fetch_on_r &&
        !pending_r);
`endif

endmodule
