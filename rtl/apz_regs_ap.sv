module apz_regs_ap
  import apz_pkg::*;
  import apz_regs_pkg::*;
#(
    parameter int unsigned N_APERTURE = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // decoded access from the register block
    input  logic              i_wr,
    input  logic [APB_AW-1:0] i_word_addr,
    input  logic [      31:0] i_wmask,
    input  logic [      31:0] i_wdata,
    output logic              o_mapped,
    output logic              o_read_only,
    output logic [      31:0] o_rdata,

    // combiner settings
    output logic                           o_restart,
    output ap_mask_t                       o_enable,
    output ap_delay_t [N_APERTURE_MAX-1:0] o_delay,

    // combiner and ingest status
    input ap_mask_t  i_absent_now,
    input ap_mask_t  i_ev_late,
    input ap_mask_t  i_ev_absent,
    input beat_num_t i_marker_beat,
    input logic      i_marker_valid
);

  localparam int unsigned AP_IDX_W = $clog2(N_APERTURE_MAX);
  localparam ap_mask_t AP_PRESENT = ap_mask_t'((1 << N_APERTURE) - 1);

  // address decode
  logic                                          sel_ctrl;
  logic                                          sel_status;
  logic                                          sel_marker;
  logic                                          sel_delay;
  logic                                          sel_absent_cnt;
  logic                                          sel_late_cnt;
  logic      [      AP_IDX_W-1:0]                index;

  // registers
  ap_mask_t                                      enable_r;
  ap_delay_t [N_APERTURE_MAX-1:0]                delay_r;
  logic                                          restart_r;
  logic      [N_APERTURE_MAX-1:0][COUNTER_W-1:0] absent_cnt;
  logic      [N_APERTURE_MAX-1:0][COUNTER_W-1:0] late_cnt;

  // reserved bits of the merged write images are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [              31:0]                new_ctrl;
  logic      [              31:0]                new_delay;
  /* verilator lint_on UNUSEDSIGNAL */

  assign index = i_word_addr[AP_IDX_W+1:2];
  assign sel_ctrl = (i_word_addr == ADDR_AP_CTRL);
  assign sel_status = (i_word_addr == ADDR_AP_STATUS);
  assign sel_marker = (i_word_addr == ADDR_MARKER_BEAT);
  assign sel_delay = (i_word_addr[APB_AW-1:AP_IDX_W+2] == ADDR_AP_DELAY_BASE[APB_AW-1:AP_IDX_W+2]);
  assign sel_absent_cnt =
      (i_word_addr[APB_AW-1:AP_IDX_W+2] == ADDR_AP_ABSENT_CNT_BASE[APB_AW-1:AP_IDX_W+2]);
  assign sel_late_cnt =
      (i_word_addr[APB_AW-1:AP_IDX_W+2] == ADDR_AP_LATE_CNT_BASE[APB_AW-1:AP_IDX_W+2]);

  assign o_read_only = sel_status || sel_marker;
  assign o_mapped = sel_ctrl || sel_status || sel_marker || sel_delay || sel_absent_cnt ||
      sel_late_cnt;

  assign new_ctrl = ({28'b0, enable_r} & ~i_wmask) | i_wdata;
  assign new_delay = ({23'b0, delay_r[index]} & ~i_wmask) | i_wdata;

  // settings, the fields of apertures beyond the build stay 0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= AP_ENABLE_RESET & AP_PRESENT;
      delay_r  <= '0;
    end else if (i_wr) begin
      if (sel_ctrl) begin
        enable_r <= new_ctrl[N_APERTURE_MAX-1:0] & AP_PRESENT;
      end
      if (sel_delay && AP_PRESENT[index]) begin
        delay_r[index] <= new_delay[AP_DELAY_W-1:0];
      end
    end
  end

  // every write of AP_CTRL restarts the combiner, whatever its strobes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) restart_r <= 1'b0;
    else restart_r <= i_wr && sel_ctrl;
  end

  // counters of the apertures present
  for (genvar a = 0; a < N_APERTURE_MAX; a++) begin : g_aperture
    if (a < N_APERTURE) begin : g_present
      apz_regs_counter #(
          .WIDTH(COUNTER_W)
      ) u_absent_cnt (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_event(i_ev_absent[a]),
          .i_clear(i_wr && sel_absent_cnt && (index == AP_IDX_W'(a))),
          .o_count(absent_cnt[a])
      );

      apz_regs_counter #(
          .WIDTH(COUNTER_W)
      ) u_late_cnt (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_event(i_ev_late[a]),
          .i_clear(i_wr && sel_late_cnt && (index == AP_IDX_W'(a))),
          .o_count(late_cnt[a])
      );
    end else begin : g_absent
      assign absent_cnt[a] = '0;
      assign late_cnt[a]   = '0;
    end
  end

  // read data
  always_comb begin
    o_rdata = '0;
    if (sel_ctrl) o_rdata = 32'(enable_r);
    if (sel_status) o_rdata = 32'(i_absent_now & AP_PRESENT);
    if (sel_marker) begin
      o_rdata = marker_beat_reg_t'{valid: i_marker_valid, beat: i_marker_beat, default: '0};
    end
    if (sel_delay) o_rdata = 32'(delay_r[index]);
    if (sel_absent_cnt) o_rdata = absent_cnt[index];
    if (sel_late_cnt) o_rdata = late_cnt[index];
  end

  assign o_restart = restart_r;
  assign o_enable  = enable_r;
  assign o_delay   = delay_r;

  // events of apertures beyond the build never occur
  logic unused_inputs;
  assign unused_inputs = ^{i_ev_absent & ~AP_PRESENT, i_ev_late & ~AP_PRESENT};

`ifndef SYNTHESIS
  logic delay_beyond;

  always_comb begin
    delay_beyond = 1'b0;
    for (int a = 0; a < N_APERTURE_MAX; a++) begin
      if (!AP_PRESENT[a] && (delay_r[a] != '0)) delay_beyond = 1'b1;
    end
  end

  // two apb accesses are at least two cycles apart
  a_restart_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) restart_r |=> !restart_r);
  a_enable_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (enable_r & ~AP_PRESENT) == '0);
  a_delay_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !delay_beyond);
  a_events_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((i_ev_absent | i_ev_late) & ~AP_PRESENT) == '0);
`endif

endmodule
