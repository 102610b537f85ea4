module apz_tb_axis_source #(
    parameter logic [31:0] SEED = 32'd1
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    output logic        o_tvalid,
    input  logic        i_tready,
    output logic [63:0] o_tdata,
    output logic [15:0] o_tuser
);
  import apz_tb_pkg::*;

  int unsigned            gap_percent = 0;
  slot_beat_t             beats         [$];
  longint unsigned        beats_sent = 0;
  logic        [31:0]     rng = SEED;

  function automatic void push(input logic [63:0] data, input logic [15:0] user);
    slot_beat_t beat;
    beat.data = data;
    beat.user = user;
    beats.push_back(beat);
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
        o_tuser <= beats[0].user;
      end
    end
  end

endmodule
