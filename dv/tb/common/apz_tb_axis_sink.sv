module apz_tb_axis_sink #(
    parameter int unsigned DATA_W = 64,
    parameter logic [31:0] SEED   = 32'd2
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_tvalid,
    output logic              o_tready,
    input  logic [DATA_W-1:0] i_tdata,
    input  logic              i_tlast
);
  import apz_tb_pkg::*;

  typedef struct packed {
    logic              last;
    logic [DATA_W-1:0] data;
  } sink_beat_t;

  int unsigned                ready_percent = 100;
  sink_beat_t                 beats          [$];
  longint unsigned            beats_taken = 0;
  longint unsigned            cycles_waiting = 0;
  logic            [    31:0] rng = SEED;

  function automatic void clear();
    beats.delete();
  endfunction

  function automatic int unsigned available();
    return beats.size();
  endfunction

  function automatic sink_beat_t pop();
    return beats.pop_front();
  endfunction

  always @(posedge i_clk) begin
    sink_beat_t beat;
    if (i_rst_n && i_tvalid && o_tready) begin
      beat.data = i_tdata;
      beat.last = i_tlast;
      beats.push_back(beat);
      beats_taken++;
    end
    if (i_rst_n && i_tvalid && !o_tready) cycles_waiting++;
    rng = rng_next(rng);
    o_tready <= i_rst_n && rng_percent(rng, ready_percent);
  end

  // source side of the handshake
  property p_valid_held;
    @(posedge i_clk) disable iff (!i_rst_n) i_tvalid && !o_tready |=> i_tvalid;
  endproperty
  property p_payload_stable;
    @(posedge i_clk) disable iff (!i_rst_n) i_tvalid && !o_tready |=> $stable({i_tdata, i_tlast});
  endproperty
  property p_payload_known;
    @(posedge i_clk) disable iff (!i_rst_n) i_tvalid |-> !$isunknown({i_tdata, i_tlast});
  endproperty

  a_valid_held :
  assert property (p_valid_held)
  else fail("axis: tvalid dropped before tready");
  a_payload_stable :
  assert property (p_payload_stable)
  else fail("axis: payload changed before tready");
  a_payload_known :
  assert property (p_payload_known)
  else fail("axis: unknown payload with tvalid");

endmodule
