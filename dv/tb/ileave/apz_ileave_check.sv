module apz_ileave_check
  import apz_pkg::*;
#(
    parameter int unsigned OL_LANES = 2 * N_OUTER
) (
    input logic i_clk,
    input logic i_rst_n,

    // requests at the ports
    input logic                    i_in_rd_valid,
    input mode_e                   i_in_rd_mode,
    input sym_idx_t [MAX_SEGS-1:0] i_in_rd_sym,
    input logic                    i_in_wr_valid,
    input mode_e                   i_in_wr_mode,
    input sym_idx_t [MAX_SEGS-1:0] i_in_wr_sym,
    input logic                    i_ol_rd_valid,
    input step_t                   i_ol_rd_step,

    // stage a of the four request streams
    input logic     [IL_LANES-1:0]                 i_in_rd_en,
    input slot_id_t                                i_in_rd_slot,
    input logic     [IL_LANES-1:0][   BANK_AW-1:0] i_in_rd_addr,
    input logic     [IL_LANES-1:0][BANK_IDX_W-1:0] i_in_rd_bank,
    input logic     [IL_LANES-1:0]                 i_in_wr_en,
    input slot_id_t                                i_in_wr_slot,
    input logic     [IL_LANES-1:0][   BANK_AW-1:0] i_in_wr_addr,
    input logic     [IL_LANES-1:0][BANK_IDX_W-1:0] i_in_wr_bank,
    input logic     [OL_LANES-1:0]                 i_ol_rd_en,
    input slot_id_t                                i_ol_rd_slot,
    input logic     [OL_LANES-1:0][   BANK_AW-1:0] i_ol_rd_addr,
    input logic     [OL_LANES-1:0][BANK_IDX_W-1:0] i_ol_rd_bank,
    input logic     [OL_LANES-1:0]                 i_ol_wr_en,
    input slot_id_t                                i_ol_wr_slot,
    input logic     [OL_LANES-1:0][   BANK_AW-1:0] i_ol_wr_addr,
    input logic     [OL_LANES-1:0][BANK_IDX_W-1:0] i_ol_wr_bank
);

  localparam int unsigned IDLE_W = $clog2(WIN_LEN + 1);
  localparam int unsigned LANE_W = $clog2(IL_LANES);

  // inner lane and symbol that read an entry
  typedef struct packed {
    logic [LANE_W-1:0] lane;
    sym_idx_t          sym;
  } lane_sym_t;

  function automatic pos_t join_pos(input logic [BANK_AW-1:0] addr,
                                    input logic [BANK_IDX_W-1:0] bank);
    return pos_t'(addr) * pos_t'(N_BANK) + pos_t'(bank);
  endfunction

  // entry positions of stage a
  pos_t [IL_LANES-1:0] in_rd_pos;
  pos_t [IL_LANES-1:0] in_wr_pos;
  pos_t [OL_LANES-1:0] ol_rd_pos;
  pos_t [OL_LANES-1:0] ol_wr_pos;
  logic [IL_LANES-1:0] in_rd_entry;
  logic [IL_LANES-1:0] in_wr_entry;
  logic [OL_LANES-1:0] ol_rd_entry;
  logic [OL_LANES-1:0] ol_wr_entry;

  // a position past the codeword holds no entry, so it is never read
  always_comb begin
    for (int n = 0; n < IL_LANES; n++) begin
      in_rd_pos[n]   = join_pos(i_in_rd_addr[n], i_in_rd_bank[n]);
      in_wr_pos[n]   = join_pos(i_in_wr_addr[n], i_in_wr_bank[n]);
      in_rd_entry[n] = in_rd_pos[n] < pos_t'(N_CODED);
      in_wr_entry[n] = in_wr_pos[n] < pos_t'(N_CODED);
    end
    for (int n = 0; n < OL_LANES; n++) begin
      ol_rd_pos[n]   = join_pos(i_ol_rd_addr[n], i_ol_rd_bank[n]);
      ol_wr_pos[n]   = join_pos(i_ol_wr_addr[n], i_ol_wr_bank[n]);
      ol_rd_entry[n] = ol_rd_pos[n] < pos_t'(N_CODED);
      ol_wr_entry[n] = ol_wr_pos[n] < pos_t'(N_CODED);
    end
  end

  // pass starts, registered in step with stage a
  logic in_rd_new_r;
  logic in_wr_new_r;
  logic ol_rd_new_r;

  // the first write of an inner pass is the end of window 0 of segment 0
  always_ff @(posedge i_clk) begin
    in_rd_new_r <= i_in_rd_valid && (i_in_rd_sym[0] == '0);
    in_wr_new_r <= i_in_wr_valid && (i_in_wr_sym[0] == sym_idx_t'(WIN_LEN - 1));
    ol_rd_new_r <= i_ol_rd_valid && (i_ol_rd_step == '0);
  end

  // inner symbols, registered in step with stage a
  mode_e                   in_rd_mode_r;
  mode_e                   in_wr_mode_r;
  sym_idx_t [MAX_SEGS-1:0] in_rd_sym_r;
  sym_idx_t [MAX_SEGS-1:0] in_wr_sym_r;

  always_ff @(posedge i_clk) begin
    in_rd_mode_r <= i_in_rd_mode;
    in_wr_mode_r <= i_in_wr_mode;
    in_rd_sym_r  <= i_in_rd_sym;
    in_wr_sym_r  <= i_in_wr_sym;
  end

  // lane and symbol of every inner lane, the symbol taken from the lane's segment
  lane_sym_t [IL_LANES-1:0] in_rd_lane_sym;
  lane_sym_t [IL_LANES-1:0] in_wr_lane_sym;

  always_comb begin
    for (int n = 0; n < IL_LANES; n++) begin
      in_rd_lane_sym[n].lane = LANE_W'(n);
      in_rd_lane_sym[n].sym  = in_rd_sym_r[lane_seg(in_rd_mode_r, n)%MAX_SEGS];
      in_wr_lane_sym[n].lane = LANE_W'(n);
      in_wr_lane_sym[n].sym  = in_wr_sym_r[lane_seg(in_wr_mode_r, n)%MAX_SEGS];
    end
  end

  // a pass is checked from its first read, at symbol 0 of segment 0 or outer step 0, and
  // writes from the other side without such a read start an unchecked pass, as does a first
  // inner pass, which reads nothing
  // a first inner pass runs the forward recursion over a whole window before its first write
  // and a later one reads while it writes, so a first write with no inner read of the slot in
  // the last WIN_LEN cycles belongs to a first pass, also right after a cancelled pass
  // an inner write must also go to an entry that the same lane read for the same symbol, because
  // a write moved into another segment at M = 16 lands on an entry that the pass has read

  // one flag per entry and slot, the wide clears below are intended
  /* verilator lint_off WIDTHCONCAT */
  logic [N_CODED-1:0] read_seen_r  [N_SLOT];
  lane_sym_t          read_by_r    [N_SLOT][N_CODED];
  logic [ N_SLOT-1:0] checking_r;
  logic [ N_SLOT-1:0] outer_side_r;
  logic [ N_SLOT-1:0] inner_read_r;
  logic [ N_SLOT-1:0] inner_recent;
  logic [ IDLE_W-1:0] inner_idle_r [N_SLOT];

  // inner read age per slot
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < N_SLOT; s++) begin
      if (!i_rst_n) inner_idle_r[s] <= IDLE_W'(WIN_LEN);
      else if ((|i_in_rd_en) && (i_in_rd_slot == slot_id_t'(s))) inner_idle_r[s] <= '0;
      else if (inner_idle_r[s] != IDLE_W'(WIN_LEN)) inner_idle_r[s] <= inner_idle_r[s] + 1'b1;
    end
  end

  always_comb begin
    for (int s = 0; s < N_SLOT; s++) begin
      inner_recent[s] = ((|i_in_rd_en) && (i_in_rd_slot == slot_id_t'(s))) ||
          (inner_idle_r[s] != IDLE_W'(WIN_LEN));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checking_r   <= '0;
      outer_side_r <= '0;
      inner_read_r <= '0;
    end else begin
      for (int s = 0; s < N_SLOT; s++) begin
        logic [N_CODED-1:0] seen;
        logic               checking;
        logic               outer_side;
        logic               inner_read;
        seen       = read_seen_r[s];
        checking   = checking_r[s];
        outer_side = outer_side_r[s];
        inner_read = inner_read_r[s];

        // pass starts
        if (in_rd_new_r && (|i_in_rd_en) && (i_in_rd_slot == slot_id_t'(s))) begin
          seen       = '0;
          checking   = 1'b1;
          outer_side = 1'b0;
          inner_read = 1'b1;
        end
        if (in_wr_new_r && (|i_in_wr_en) && (i_in_wr_slot == slot_id_t'(s))) begin
          if (!inner_read || !inner_recent[s]) checking = 1'b0;
          inner_read = 1'b0;
        end
        if (ol_rd_new_r && (|i_ol_rd_en) && (i_ol_rd_slot == slot_id_t'(s))) begin
          seen       = '0;
          checking   = 1'b1;
          outer_side = 1'b1;
        end
        if ((|i_in_wr_en) && (i_in_wr_slot == slot_id_t'(s)) && outer_side) begin
          checking   = 1'b0;
          outer_side = 1'b0;
        end
        if ((|i_ol_wr_en) && (i_ol_wr_slot == slot_id_t'(s)) && !outer_side) begin
          checking   = 1'b0;
          outer_side = 1'b1;
        end

        // reads
        for (int n = 0; n < IL_LANES; n++) begin
          if (i_in_rd_en[n] && (i_in_rd_slot == slot_id_t'(s)) && in_rd_entry[n]) begin
            seen[in_rd_pos[n]] = 1'b1;
            read_by_r[s][in_rd_pos[n]] <= in_rd_lane_sym[n];
          end
        end
        for (int n = 0; n < OL_LANES; n++) begin
          if (i_ol_rd_en[n] && (i_ol_rd_slot == slot_id_t'(s)) && ol_rd_entry[n]) begin
            seen[ol_rd_pos[n]] = 1'b1;
          end
        end

        // writes before reads
        for (int n = 0; n < IL_LANES; n++) begin
          if (checking && i_in_wr_en[n] && (i_in_wr_slot == slot_id_t'(s))) begin
            logic      read_first;
            lane_sym_t read_by;
            read_first = in_wr_entry[n] && seen[in_wr_pos[n]];
            a_inner_read_first :
            assert (read_first)
            else $error("apz_ileave: slot %0d entry %0d written before read", s, in_wr_pos[n]);

            // the read of this cycle takes the place of the stored one
            read_by = read_by_r[s][in_wr_pos[n]];
            for (int m = 0; m < IL_LANES; m++) begin
              if (i_in_rd_en[m] && (i_in_rd_slot == slot_id_t'(s)) &&
                  (in_rd_pos[m] == in_wr_pos[n]))
                read_by = in_rd_lane_sym[m];
            end
            if (read_first) begin
              a_inner_read_same_symbol :
              assert (read_by == in_wr_lane_sym[n])
              else
                $error(
                    "apz_ileave: slot %0d entry %0d of lane %0d sym %0d, read by lane %0d sym %0d",
                    s,
                    in_wr_pos[n],
                    n,
                    in_wr_lane_sym[n].sym,
                    read_by.lane,
                    read_by.sym
                );
            end
          end
        end
        for (int n = 0; n < OL_LANES; n++) begin
          if (checking && i_ol_wr_en[n] && (i_ol_wr_slot == slot_id_t'(s))) begin
            a_outer_read_first :
            assert (ol_wr_entry[n] && seen[ol_wr_pos[n]])
            else $error("apz_ileave: slot %0d entry %0d written before read", s, ol_wr_pos[n]);
          end
        end

        read_seen_r[s]  <= seen;
        checking_r[s]   <= checking;
        outer_side_r[s] <= outer_side;
        inner_read_r[s] <= inner_read;
      end
    end
  end

  /* verilator lint_on WIDTHCONCAT */

endmodule
