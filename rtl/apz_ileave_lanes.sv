module apz_ileave_lanes
  import apz_pkg::*;
(
    input  mode_e                   i_mode,
    input  sym_idx_t [MAX_SEGS-1:0] i_sym,
    output pos_t     [IL_LANES-1:0] o_pos,
    output logic     [IL_LANES-1:0] o_used
);

  // segment and bit of a lane for one mode
  function automatic int unsigned lane_seg(input int unsigned m, input int unsigned lane);
    return (m >= 6) ? 0 : lane / m;
  endfunction

  function automatic int unsigned lane_bit(input int unsigned m, input int unsigned lane);
    return (m >= 6) ? lane : lane % m;
  endfunction

  function automatic bit lane_used(input int unsigned m, input int unsigned lane);
    case (m)
      4: return lane < 16;
      5: return lane < 10;
      6: return lane < 6;
      default: return lane < 7;
    endcase
  endfunction

  // first inner position of each segment's symbol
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

  // lane positions
  for (genvar n = 0; n < IL_LANES; n++) begin : g_lane
    localparam int unsigned SEG16 = lane_seg(4, n);
    localparam int unsigned SEG32 = lane_seg(5, n);
    localparam pos_t BIT16 = pos_t'(lane_bit(4, n));
    localparam pos_t BIT32 = pos_t'(lane_bit(5, n));
    localparam pos_t BIT64 = pos_t'(lane_bit(6, n));
    localparam bit USED16 = lane_used(4, n);
    localparam bit USED32 = lane_used(5, n);
    localparam bit USED64 = lane_used(6, n);
    localparam bit USED128 = lane_used(7, n);

    always_comb begin
      case (i_mode)
        MODE_M16: begin
          o_pos[n]  = seg_base[SEG16%MAX_SEGS] + BIT16;
          o_used[n] = USED16;
        end
        MODE_M32: begin
          o_pos[n]  = seg_base[SEG32%MAX_SEGS] + BIT32;
          o_used[n] = USED32;
        end
        MODE_M64: begin
          o_pos[n]  = seg_base[0] + BIT64;
          o_used[n] = USED64;
        end
        default: begin
          o_pos[n]  = seg_base[0] + BIT64;
          o_used[n] = USED128;
        end
      endcase
    end
  end

endmodule
