module apz_tb_stream_source #(
    parameter int unsigned WIDTH = 64,
    parameter logic [31:0] SEED = 32'd1
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  int unsigned                 i_gap_percent,
    output logic                        o_tvalid,
    input  logic                        i_tready,
    output logic            [WIDTH-1:0] o_payload,
    output longint unsigned             o_beats_sent
);
  import apz_tb_pkg::*;

  logic            [WIDTH-1:0] beats          [$];
  logic            [     31:0] rng = SEED;
  longint unsigned             beats_sent = 0;

  assign o_beats_sent = beats_sent;

  function automatic void push(input logic [WIDTH-1:0] payload);
    beats.push_back(payload);
  endfunction

  function automatic void clear();
    beats.delete();
  endfunction

  // beats queued and not yet taken, the one on the bus included
  function automatic int unsigned pending();
    return beats.size();
  endfunction

  // a raised valid is held until taken, and a queued beat is offered unless a random gap falls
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
      offer = (beats.size() != 0) && !rng_percent(rng, i_gap_percent);
      o_tvalid <= offer;
      if (offer) o_payload <= beats[0];
    end
  end

endmodule
