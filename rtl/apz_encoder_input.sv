module apz_encoder_input
  import apz_pkg::*;
#(
    parameter  int unsigned QUEUE_W  = 24,
    localparam int unsigned QUEUE_CW = $clog2(QUEUE_W + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dp_rst_n,

    // settings, sampled with the first beat of a frame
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

    // info bits of the current frame, oldest in head bit 2
    output logic [         2:0] o_bits_head,
    output logic [QUEUE_CW-1:0] o_bits_count,
    input  logic [         1:0] i_bits_pop,

    // current frame
    output logic   o_frame_valid,
    output mode_e  o_frame_mode,
    output rate_e  o_frame_rate,
    output count_t o_frame_pulse,
    output logic   o_frame_end,
    output logic   o_frame_len_err,
    input  logic   i_frame_done
);

  localparam int unsigned PUSH_LIMIT = QUEUE_W - 8;
  localparam int unsigned BYTE_CW = 11;
  localparam int unsigned TRAILER_BYTES = 5;

  // a beat gives the bytes before its first cleared keep bit, so a sparse keep drops the rest
  function automatic logic [3:0] keep_bytes(input logic [7:0] keep);
    logic [3:0] bytes;
    logic       run;
    bytes = 4'd0;
    run   = 1'b1;
    for (int i = 0; i < 8; i++) begin
      run = run && keep[i];
      if (run) bytes = 4'(i + 1);
    end
    return bytes;
  endfunction

  // input frame tracking
  logic                        frame_open_r;
  logic                        dp_open_r;
  logic                        discard;
  logic                        accept;
  logic                        take_beat;

  // beat register
  logic                        beat_valid_r;
  logic         [        63:0] beat_data_r;
  logic         [         3:0] beat_bytes_r;
  logic         [         3:0] beat_index_r;
  logic                        beat_last_r;
  mode_e                       beat_mode_r;
  rate_e                       beat_rate_r;
  count_t                      beat_pulse_r;
  logic                        beat_release;

  // frame state
  input_state_e                state_r;
  input_state_e                state_nxt;
  mode_e                       frame_mode_r;
  rate_e                       frame_rate_r;
  count_t                      frame_pulse_r;
  logic         [ BYTE_CW-1:0] data_count_r;
  logic         [ BYTE_CW-1:0] data_len;
  logic                        data_full;
  logic                        input_done_r;
  logic                        long_r;
  logic                        short_r;
  logic         [         2:0] trailer_index_r;
  logic         [        31:0] crc_r;
  logic         [        31:0] crc_byte;
  logic         [        31:0] crc_fill;

  // byte push
  logic                        space;
  logic                        take_byte;
  logic                        pad_byte;
  logic                        trailer_byte;
  logic                        push;
  logic         [         7:0] push_data;
  logic         [         7:0] beat_byte;
  logic         [         7:0] trailer_data;

  // bit queue
  logic         [ QUEUE_W-1:0] queue_r;
  logic         [QUEUE_CW-1:0] queue_count_r;
  logic         [ QUEUE_W-1:0] queue_shift;
  logic         [QUEUE_CW-1:0] queue_mid;

  // acceptance
  always_comb begin
    discard = frame_open_r && !dp_open_r;
    accept = !beat_valid_r && (frame_open_r || i_cfg_enable);
    o_data_tready = i_rst_n && i_dp_rst_n && (discard || accept);
    take_beat = i_data_tvalid && o_data_tready && !discard;
  end

  // frame_open_r survives a soft reset and dp_open_r does not, so while they differ the tail
  // of an interrupted frame is taken and discarded
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_open_r <= 1'b0;
    end else if (i_data_tvalid && o_data_tready) begin
      frame_open_r <= !i_data_tlast;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_dp_rst_n) begin
      dp_open_r <= 1'b0;
    end else if (take_beat) begin
      dp_open_r <= !i_data_tlast;
    end
  end

  // beat register
  always_ff @(posedge i_clk) begin
    if (!i_dp_rst_n) begin
      beat_valid_r <= 1'b0;
      beat_index_r <= '0;
    end else if (take_beat) begin
      beat_valid_r <= 1'b1;
      beat_index_r <= '0;
    end else begin
      if (beat_release) beat_valid_r <= 1'b0;
      if (take_byte) beat_index_r <= beat_index_r + 4'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_beat) begin
      beat_data_r  <= i_data_tdata;
      beat_bytes_r <= keep_bytes(i_data_tkeep);
      beat_last_r  <= i_data_tlast;
      if (!frame_open_r) begin
        beat_mode_r  <= i_cfg_mode;
        beat_rate_r  <= i_cfg_rate;
        beat_pulse_r <= i_cfg_pulse;
      end
    end
  end

  // byte selection
  always_comb begin
    data_len = (frame_rate_r == RATE_2_3) ? BYTE_CW'(DATA_BYTES_RATE23) :
        BYTE_CW'(DATA_BYTES_RATE12);
    data_full = (data_count_r == data_len);
    space = (queue_count_r <= QUEUE_CW'(PUSH_LIMIT));
    beat_byte = beat_data_r[8*beat_index_r[2:0]+:8];

    take_byte = (state_r == INPUT_DATA) && !data_full && beat_valid_r && !input_done_r &&
        (beat_index_r < beat_bytes_r) && space;
    pad_byte = (state_r == INPUT_DATA) && !data_full && input_done_r && space;
    trailer_byte = (state_r == INPUT_TRAILER) && space;

    // the beat is dropped once the data field is full, which cuts a long frame
    beat_release = (state_r != INPUT_IDLE) && beat_valid_r && !input_done_r &&
        (data_full || ((beat_index_r + 4'(take_byte)) >= beat_bytes_r));

    case (trailer_index_r)
      3'd0: trailer_data = {6'd0, crc_r[31:30]};
      3'd1: trailer_data = crc_r[29:22];
      3'd2: trailer_data = crc_r[21:14];
      3'd3: trailer_data = crc_r[13:6];
      default: trailer_data = {crc_r[5:0], 2'd0};
    endcase

    push = take_byte || pad_byte || trailer_byte;
    if (take_byte) push_data = beat_byte;
    else if (trailer_byte) push_data = trailer_data;
    else push_data = 8'd0;
  end

  // crc of data and fill bits
  apz_crc32_step #(
      .BITS(8)
  ) u_crc_byte (
      .i_crc (crc_r),
      .i_data(push_data),
      .o_crc (crc_byte)
  );

  apz_crc32_step #(
      .BITS(FILL_BITS)
  ) u_crc_fill (
      .i_crc (crc_r),
      .i_data('0),
      .o_crc (crc_fill)
  );

  // frame sequence
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      INPUT_IDLE: if (beat_valid_r) state_nxt = INPUT_DATA;
      INPUT_DATA: if (data_full) state_nxt = INPUT_FILL;
      INPUT_FILL: state_nxt = INPUT_TRAILER;
      INPUT_TRAILER:
      if (trailer_byte && (trailer_index_r == 3'(TRAILER_BYTES - 1))) state_nxt = INPUT_END;
      INPUT_END: if (i_frame_done) state_nxt = INPUT_IDLE;
      default: state_nxt = INPUT_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_dp_rst_n) begin
      state_r <= INPUT_IDLE;
      data_count_r <= '0;
      input_done_r <= 1'b0;
      long_r <= 1'b0;
      short_r <= 1'b0;
      trailer_index_r <= '0;
      crc_r <= CRC_INIT;
    end else begin
      state_r <= state_nxt;

      if (state_r == INPUT_IDLE) begin
        data_count_r <= '0;
        input_done_r <= 1'b0;
        long_r <= 1'b0;
        short_r <= 1'b0;
        trailer_index_r <= '0;
        crc_r <= CRC_INIT;
      end else begin
        if (take_byte || pad_byte) begin
          data_count_r <= data_count_r + BYTE_CW'(1);
          crc_r <= crc_byte;
        end else if (state_r == INPUT_FILL) begin
          crc_r <= crc_fill;
        end

        if (trailer_byte) trailer_index_r <= trailer_index_r + 3'd1;

        if (beat_release) begin
          if (beat_last_r) input_done_r <= 1'b1;
          if (data_full && (beat_index_r < beat_bytes_r)) long_r <= 1'b1;
          if (beat_last_r && ((data_count_r + BYTE_CW'(take_byte)) < data_len)) short_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == INPUT_IDLE) begin
      frame_mode_r  <= beat_mode_r;
      frame_rate_r  <= beat_rate_r;
      frame_pulse_r <= beat_pulse_r;
    end
  end

  // bit queue, oldest bit in the top position
  always_comb begin
    queue_shift = queue_r << i_bits_pop;
    queue_mid   = queue_count_r - QUEUE_CW'(i_bits_pop);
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

  always_comb begin
    o_bits_head = queue_r[QUEUE_W-1-:3];
    o_bits_count = queue_count_r;
    o_frame_valid = (state_r != INPUT_IDLE);
    o_frame_mode = frame_mode_r;
    o_frame_rate = frame_rate_r;
    o_frame_pulse = frame_pulse_r;
    o_frame_end = (state_r == INPUT_END) && input_done_r;
    o_frame_len_err = long_r || short_r;
  end

  // assertions
`ifndef SYNTHESIS
  if (!PARAMS_OK) begin : g_params
    $error("apz_encoder_input: build parameters out of range");
  end

  no_accept_in_reset :
  assert property (@(posedge i_clk) (!i_rst_n || !i_dp_rst_n) |-> !o_data_tready);

  // a beat offered and refused stays offered unchanged
  logic        held_r;
  logic [63:0] held_data_r;
  logic [ 7:0] held_keep_r;
  logic        held_last_r;

  always_ff @(posedge i_clk) begin
    held_r      <= i_rst_n && i_data_tvalid && !o_data_tready;
    held_data_r <= i_data_tdata;
    held_keep_r <= i_data_tkeep;
    held_last_r <= i_data_tlast;
  end

  beat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    held_r |-> i_data_tvalid && i_data_tdata == held_data_r && i_data_tkeep == held_keep_r &&
      i_data_tlast == held_last_r);

  open_copy_agrees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dp_open_r |-> frame_open_r);

  pop_within_queue :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n)
    QUEUE_CW'(i_bits_pop) <= queue_count_r);

  pop_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n)
    (i_bits_pop != 2'd0) |-> o_frame_valid);

  queue_in_range :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n) queue_count_r <= QUEUE_CW'(QUEUE_W));

  byte_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n)
    (state_r != INPUT_IDLE) |-> (data_count_r <= data_len));

  trailer_in_range :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n)
    (state_r == INPUT_TRAILER) |-> (trailer_index_r < 3'(TRAILER_BYTES)));

  beat_index_in_range :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n)
    beat_valid_r |-> (beat_index_r <= beat_bytes_r));

  done_only_at_end :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n) i_frame_done |-> o_frame_end);
`endif

endmodule
