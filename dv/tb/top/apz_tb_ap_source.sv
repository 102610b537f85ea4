module apz_tb_ap_source #(
    parameter int unsigned N_APERTURE = 4,
    parameter logic [31:0] SEED = 32'd1
) (
    input  logic                        i_clk,
    output logic [N_APERTURE-1:0]       o_tvalid,
    input  logic [N_APERTURE-1:0]       i_tready,
    output logic [N_APERTURE-1:0][63:0] o_tdata,
    output logic [N_APERTURE-1:0][31:0] o_tuser
);
  import apz_tb_pkg::*;

  typedef struct {
    logic [63:0] data;
    logic [15:0] erased;
    logic [15:0] number;
  } ap_beat_t;

  ap_beat_t               beats          [N_APERTURE] [$];
  int unsigned            gap_percent    [N_APERTURE];
  bit                     stopped        [N_APERTURE];
  // holds every aperture at once, which pauses the slot timing without a gap between them
  bit                     hold = 1'b0;
  int unsigned            period         [N_APERTURE];
  int unsigned            phase          [N_APERTURE];
  longint unsigned        taken          [N_APERTURE];
  // an aperture offers number x only while x is less than lead_limit numbers past the lowest
  // number that any other running aperture has not yet had taken; 0 turns the rule off
  int unsigned            lead_limit = 0;
  longint unsigned        tick = 0;
  logic            [31:0] rng = SEED;

  initial begin
    for (int a = 0; a < int'(N_APERTURE); a++) begin
      gap_percent[a] = 0;
      stopped[a] = 1'b0;
      period[a] = 0;
      phase[a] = 0;
      taken[a] = 0;
    end
    o_tvalid = '0;
    o_tdata  = '0;
    o_tuser  = '0;
  end

  function automatic void push(input int a, input logic [63:0] data, input logic [15:0] erased,
                               input logic [15:0] number);
    ap_beat_t beat;
    beat.data   = data;
    beat.erased = erased;
    beat.number = number;
    beats[a].push_back(beat);
  endfunction

  // beats queued and not yet taken, the one on the bus included
  function automatic int unsigned pending(input int a);
    return beats[a].size();
  endfunction

  function automatic int unsigned pending_all();
    int unsigned n;
    n = 0;
    for (int a = 0; a < int'(N_APERTURE); a++) n += beats[a].size();
    return n;
  endfunction

  // drops the queued beats that are not on the bus
  function automatic void clear(input int a);
    while (beats[a].size() > (o_tvalid[a] ? 1 : 0)) void'(beats[a].pop_back());
  endfunction

  function automatic int diff(input logic [15:0] x, input logic [15:0] y);
    return int'($signed(16'(x - y)));
  endfunction

  function automatic bit within_lead(input int a);
    if (lead_limit == 0) return 1'b1;
    for (int b = 0; b < int'(N_APERTURE); b++) begin
      if (b == a || stopped[b] || beats[b].size() == 0) continue;
      if (diff(beats[a][0].number, beats[b][0].number) >= int'(lead_limit)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // a raised valid is held until taken; the inputs are ready in every cycle out of reset
  always @(posedge i_clk) begin
    bit offer[N_APERTURE];
    for (int a = 0; a < int'(N_APERTURE); a++) begin
      if (o_tvalid[a] && i_tready[a]) begin
        void'(beats[a].pop_front());
        taken[a]++;
      end
    end
    tick++;
    for (int a = 0; a < int'(N_APERTURE); a++) begin
      rng = rng_next(rng);
      if (o_tvalid[a] && !i_tready[a]) begin
        offer[a] = 1'b1;
      end else begin
        offer[a] = beats[a].size() != 0 && !stopped[a] && !hold && !rng_percent(rng, gap_percent[a])
            && (period[a] == 0 || tick % period[a] == phase[a]) && within_lead(a);
      end
    end
    for (int a = 0; a < int'(N_APERTURE); a++) begin
      o_tvalid[a] <= offer[a];
      if (offer[a]) begin
        o_tdata[a] <= beats[a][0].data;
        o_tuser[a] <= {beats[a][0].number, beats[a][0].erased};
      end
    end
  end

endmodule
