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

  int unsigned            gap_percent = 0;
  frame_beat_t            beats         [$];
  longint unsigned        beats_sent = 0;
  longint unsigned        frames_sent = 0;
  logic        [31:0]     rng = SEED;

  function automatic void push(input logic [63:0] data, input logic [7:0] keep, input logic last);
    frame_beat_t beat;
    beat.data = data;
    beat.keep = keep;
    beat.last = last;
    beats.push_back(beat);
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
    beats.delete();
  endfunction

  // beats queued and not yet taken, the one on the bus included
  function automatic int unsigned pending();
    return beats.size();
  endfunction

  always @(posedge i_clk) begin
    logic taken;
    logic offer;
    taken = o_tvalid && i_tready && i_rst_n;
    if (taken) begin
      if (beats[0].last) frames_sent++;
      void'(beats.pop_front());
      beats_sent++;
    end
    rng = rng_next(rng);
    if (!i_rst_n) begin
      o_tvalid <= 1'b0;
    end else if (o_tvalid && !taken) begin
      o_tvalid <= 1'b1;
    end else begin
      offer = (beats.size() != 0) && !rng_percent(rng, gap_percent);
      o_tvalid <= offer;
      if (offer) begin
        o_tdata <= beats[0].data;
        o_tkeep <= beats[0].keep;
        o_tlast <= beats[0].last;
      end
    end
  end

endmodule
