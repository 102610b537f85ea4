module apz_tb_axis_source #(
    parameter logic [31:0] SEED = 32'd1
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    output logic        o_tvalid,
    input  logic        i_tready,
    output logic [63:0] o_tdata,
    output logic [15:0] o_tuser,
    output logic [15:0] o_beat_num
);
  import apz_tb_pkg::*;

  int unsigned     gap_percent = 0;
  longint unsigned beats_sent;
  logic     [15:0] first_beat_num = '0;

  // the beat on offer is always the next one taken, so its number follows from the count
  assign o_beat_num = first_beat_num + 16'(beats_sent);

  function automatic void push(input logic [63:0] data, input logic [15:0] user);
    slot_beat_t beat;
    beat.data = data;
    beat.user = user;
    u_stream.push(beat);
  endfunction

  function automatic void clear();
    u_stream.clear();
  endfunction

  // beats queued and not yet taken, the one on the bus included
  function automatic int unsigned pending();
    return u_stream.pending();
  endfunction

  apz_tb_stream_source #(
      .WIDTH($bits(slot_beat_t)),
      .SEED (SEED)
  ) u_stream (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_gap_percent(gap_percent),
      .o_tvalid     (o_tvalid),
      .i_tready     (i_tready),
      .o_payload    ({o_tdata, o_tuser}),
      .o_beats_sent (beats_sent)
  );

endmodule
