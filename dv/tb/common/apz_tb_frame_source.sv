module apz_tb_frame_source #(
    parameter logic [31:0] SEED = 32'd5
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    output logic        o_tvalid,
    input  logic        i_tready,
    output logic [63:0] o_tdata,
    output logic [ 7:0] o_tkeep,
    output logic        o_tlast
);
  import apz_tb_pkg::*;

  typedef struct packed {
    logic [63:0] data;
    logic [7:0]  keep;
    logic        last;
  } frame_beat_t;

  int unsigned     gap_percent = 0;
  longint unsigned beats_sent;
  longint unsigned frames_sent = 0;

  function automatic void push(input logic [63:0] data, input logic [7:0] keep, input logic last);
    frame_beat_t beat;
    beat.data = data;
    beat.keep = keep;
    beat.last = last;
    u_stream.push(beat);
  endfunction

  // a whole frame of bytes, eight a beat with byte 0 in the low bits, tkeep contiguous
  function automatic void push_bytes(input logic [7:0] bytes[]);
    for (int b = 0; b < bytes.size(); b += 8) begin
      logic [63:0] data;
      logic [ 7:0] keep;
      data = '0;
      keep = '0;
      for (int k = 0; k < 8 && b + k < bytes.size(); k++) begin
        data[8*k+:8] = bytes[b+k];
        keep[k] = 1'b1;
      end
      push(data, keep, b + 8 >= bytes.size());
    end
  endfunction

  function automatic void clear();
    u_stream.clear();
  endfunction

  // beats queued and not yet taken, the one on the bus included
  function automatic int unsigned pending();
    return u_stream.pending();
  endfunction

  apz_tb_stream_source #(
      .WIDTH($bits(frame_beat_t)),
      .SEED (SEED)
  ) u_stream (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_gap_percent(gap_percent),
      .o_tvalid     (o_tvalid),
      .i_tready     (i_tready),
      .o_payload    ({o_tdata, o_tkeep, o_tlast}),
      .o_beats_sent (beats_sent)
  );

  always @(posedge i_clk) begin
    if (o_tvalid && i_tready && i_rst_n && o_tlast) frames_sent++;
  end

endmodule
