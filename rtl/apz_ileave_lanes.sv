module apz_ileave_lanes
  import apz_pkg::*;
(
    input  mode_e                   i_mode,
    input  sym_idx_t [MAX_SEGS-1:0] i_sym,
    output pos_t     [IL_LANES-1:0] o_pos,
    output logic     [IL_LANES-1:0] o_used
);

  // segment base positions
  pos_t [MAX_SEGS-1:0] seg_base;

  always_comb begin
    for (int t = 0; t < MAX_SEGS; t++) begin
      pos_t sym4;
      pos_t sym1;
      sym4 = pos_t'(i_sym[t]) << 2;
      sym1 = pos_t'(i_sym[t]);
      case (i_mode)
        MODE_M16: seg_base[t] = sym4;
        MODE_M32: seg_base[t] = sym4 + sym1;
        MODE_M64: seg_base[t] = sym4 + (sym1 << 1);
        default:  seg_base[t] = (sym4 << 1) - sym1;
      endcase
    end
  end

  // lane positions, the lane map of every mode fixed at elaboration
  for (genvar n = 0; n < IL_LANES; n++) begin : g_lane
    pos_t [MODE_COUNT-1:0] mode_pos;
    logic [MODE_COUNT-1:0] mode_used;

    for (genvar mode = 0; mode < MODE_COUNT; mode++) begin : g_mode
      localparam mode_e MODE = mode_e'(mode);
      localparam int unsigned SEG = lane_seg(MODE, n) % MAX_SEGS;
      localparam pos_t OFFSET = pos_t'(lane_offset(MODE, n));

      assign mode_pos[mode]  = seg_base[SEG] + OFFSET;
      assign mode_used[mode] = lane_used(MODE, n);
    end

    assign o_pos[n]  = mode_pos[i_mode];
    assign o_used[n] = mode_used[i_mode];
  end

endmodule
