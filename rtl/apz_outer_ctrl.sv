module apz_outer_ctrl
  import apz_pkg::*;
  import apz_outer_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // pass control
    input  logic     i_start,
    input  slot_id_t i_start_slot,
    input  decbuf_t  i_start_dec,
    input  rate_e    i_start_rate,
    input  logic     i_start_first,
    input  logic     i_cancel,
    output logic     o_busy,
    output logic     o_done,

    // pass settings
    output slot_id_t o_slot,
    output decbuf_t  o_dec_buf,
    output rate_e    o_rate,
    output logic     o_first,

    // read requests and their returns
    output logic  o_rd_valid,
    output step_t o_rd_step,
    output logic  o_ret_valid,
    output step_t o_ret_step,

    // forward recursion
    output logic     o_al_valid,
    output logic     o_al_first,
    output logic     o_al_punct,
    output logic     o_ws_we,
    output ws_addr_t o_ws_waddr,
    output logic     o_alpha_we,

    // backward recursion
    output logic     o_ws_re,
    output ws_addr_t o_ws_raddr,
    output logic     o_bnd_re,
    output win_idx_t o_bnd_raddr,
    output logic     o_bt_valid,
    output logic     o_bt_valid_last,
    output logic     o_bt_first,
    output logic     o_bt_first_last,
    output logic     o_bt_seg_end,
    output logic     o_bnd_we,
    output win_idx_t o_bnd_waddr,

    // extrinsic and decision writes
    output logic  o_wr_valid,
    output logic  o_wr_valid_last,
    output logic  o_wr_punct,
    output step_t o_wr_step
);

  // forward stages count from the read request, backward ones from the window store read
  localparam int unsigned AL_LAT = ILV_RD_LAT + 1;
  localparam int unsigned BND_WR_LAT = 3;
  localparam int unsigned WR_LAT = 6;
  localparam int unsigned DRAIN_W = $clog2(ILV_RD_LAT + 1);

  outer_state_e               state_r;
  slot_id_t                   slot_r;
  decbuf_t                    dec_r;
  rate_e                      rate_r;
  logic                       first_r;
  logic         [DRAIN_W-1:0] drain_r;

  step_t                      pass_len;
  step_t                      pass_last_len;
  win_idx_t                   pass_last_window;

  assign pass_len         = seg_len(rate_r);
  assign pass_last_len    = last_len(rate_r);
  assign pass_last_window = last_window(rate_r);

  logic accept;
  logic cancel;
  logic finish;

  assign accept = i_start && (state_r == OUTER_IDLE);
  assign cancel = i_cancel && (state_r == OUTER_RUN);

  logic done_r;

  // pass state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= OUTER_IDLE;
      slot_r  <= '0;
      dec_r   <= '0;
      rate_r  <= RATE_1_2;
      first_r <= 1'b0;
      drain_r <= '0;
      done_r  <= 1'b0;
    end else begin
      done_r <= 1'b0;
      case (state_r)
        OUTER_IDLE: begin
          if (accept) begin
            state_r <= OUTER_RUN;
            slot_r  <= i_start_slot;
            dec_r   <= i_start_dec;
            rate_r  <= i_start_rate;
            first_r <= i_start_first;
          end
        end
        OUTER_RUN: begin
          if (cancel) begin
            state_r <= OUTER_DRAIN;
            drain_r <= DRAIN_W'(ILV_RD_LAT - 1);
          end else if (finish) begin
            state_r <= OUTER_IDLE;
            done_r  <= 1'b1;
          end
        end
        default: begin
          if (drain_r == '0) begin
            state_r <= OUTER_IDLE;
            done_r  <= 1'b1;
          end else begin
            drain_r <= drain_r - 1'b1;
          end
        end
      endcase
    end
  end

  assign o_done = done_r;
  assign o_busy    = state_r != OUTER_IDLE;
  assign o_slot    = slot_r;
  assign o_dec_buf = dec_r;
  assign o_rate    = rate_r;
  assign o_first   = first_r;

  // read requests
  logic  rd_active_r;
  step_t rd_step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_active_r <= 1'b0;
      rd_step_r   <= '0;
    end else if (accept) begin
      rd_active_r <= 1'b1;
      rd_step_r   <= '0;
    end else if (cancel) begin
      rd_active_r <= 1'b0;
    end else if (rd_active_r) begin
      rd_step_r <= rd_step_r + 1'b1;
      if (rd_step_r == pass_len - 1'b1) rd_active_r <= 1'b0;
    end
  end

  assign o_rd_valid = rd_active_r;
  assign o_rd_step  = rd_step_r;

  // returns and forward recursion
  logic  al_valid_r [AL_LAT];
  step_t al_step_r  [AL_LAT];
  logic  ws_we_r;
  step_t ws_step_r;
  logic  alpha_we_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cancel) begin
      for (int k = 0; k < AL_LAT; k++) begin
        al_valid_r[k] <= 1'b0;
        al_step_r[k]  <= '0;
      end
      ws_we_r    <= 1'b0;
      ws_step_r  <= '0;
      alpha_we_r <= 1'b0;
    end else begin
      al_valid_r[0] <= rd_active_r;
      al_step_r[0]  <= rd_step_r;
      for (int k = 1; k < AL_LAT; k++) begin
        al_valid_r[k] <= al_valid_r[k-1];
        al_step_r[k]  <= al_step_r[k-1];
      end
      ws_we_r    <= al_valid_r[AL_LAT-1];
      ws_step_r  <= al_step_r[AL_LAT-1];
      alpha_we_r <= ws_we_r && (ws_step_r == pass_len - 1'b1);
    end
  end

  assign o_ret_valid = al_valid_r[AL_LAT-2];
  assign o_ret_step  = al_step_r[AL_LAT-2];
  assign o_al_valid  = al_valid_r[AL_LAT-1];
  assign o_al_first  = al_valid_r[AL_LAT-1] && (al_step_r[AL_LAT-1] == '0);
  assign o_al_punct  = (rate_r == RATE_2_3) && al_step_r[AL_LAT-1][0];
  assign o_ws_we     = ws_we_r;
  assign o_ws_waddr  = {ws_step_r[WIN_OFS_W], ws_step_r[WIN_OFS_W-1:0]};
  assign o_alpha_we  = alpha_we_r;

  // backward sequence, one window behind the forward recursion
  logic     bt_active_r;
  logic     bt_first_r;
  win_idx_t bt_window_r;
  step_t    bt_step_r;
  logic     bt_window_end;
  logic     bt_last_window;
  logic     bt_start;
  logic     finishing_r;

  assign bt_window_end  = bt_step_r[WIN_OFS_W-1:0] == '0;
  assign bt_last_window = bt_window_r == pass_last_window;
  assign bt_start       = ws_we_r && (ws_step_r == step_t'(WIN_LEN - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cancel || accept) begin
      bt_active_r <= 1'b0;
      bt_first_r  <= 1'b0;
      bt_window_r <= '0;
      bt_step_r   <= '0;
      finishing_r <= 1'b0;
    end else if (bt_start) begin
      bt_active_r <= 1'b1;
      bt_first_r  <= 1'b1;
      bt_window_r <= '0;
      bt_step_r   <= step_t'(WIN_LEN - 1);
    end else if (bt_active_r) begin
      bt_first_r <= bt_window_end;
      if (!bt_window_end) begin
        bt_step_r <= bt_step_r - 1'b1;
      end else if (bt_last_window) begin
        bt_active_r <= 1'b0;
        finishing_r <= 1'b1;
      end else begin
        bt_window_r <= bt_window_r + 1'b1;
        if (bt_window_r + 1'b1 == pass_last_window) begin
          bt_step_r <= pass_len - 1'b1;
        end else begin
          bt_step_r <= step_t'({bt_window_r + 1'b1, {WIN_OFS_W{1'b1}}});
        end
      end
    end
  end

  assign o_ws_re     = bt_active_r;
  assign o_ws_raddr  = {bt_window_r[0], bt_step_r[WIN_OFS_W-1:0]};
  assign o_bnd_re    = bt_active_r && bt_first_r && !bt_last_window;
  assign o_bnd_raddr = bt_window_r + 1'b1;

  // backward pipeline
  beta_stage_t bt_stage;
  beta_stage_t bt_pipe_r    [1:WR_LAT];
  logic        bt_pipe_busy;

  always_comb begin
    bt_stage.valid = bt_active_r;
    bt_stage.valid_last = bt_active_r && (bt_step_r < pass_last_len);
    bt_stage.first = bt_active_r && bt_first_r;
    bt_stage.first_last = bt_active_r && (bt_last_window ? (bt_step_r == pass_last_len - 1'b1) :
        bt_first_r);
    bt_stage.seg_end = bt_last_window;
    bt_stage.window_end = bt_active_r && bt_window_end;
    bt_stage.window = bt_window_r;
    bt_stage.step = bt_step_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cancel) begin
      for (int k = 1; k <= WR_LAT; k++) bt_pipe_r[k] <= '0;
    end else begin
      bt_pipe_r[1] <= bt_stage;
      for (int k = 2; k <= WR_LAT; k++) bt_pipe_r[k] <= bt_pipe_r[k-1];
    end
  end

  always_comb begin
    bt_pipe_busy = 1'b0;
    for (int k = 1; k < WR_LAT; k++) bt_pipe_busy |= bt_pipe_r[k].valid;
  end

  assign finish          = finishing_r && !bt_pipe_busy;

  assign o_bt_valid      = bt_pipe_r[1].valid;
  assign o_bt_valid_last = bt_pipe_r[1].valid_last;
  assign o_bt_first      = bt_pipe_r[1].first;
  assign o_bt_first_last = bt_pipe_r[1].first_last;
  assign o_bt_seg_end    = bt_pipe_r[1].seg_end;
  assign o_bnd_we        = bt_pipe_r[BND_WR_LAT].window_end;
  assign o_bnd_waddr     = bt_pipe_r[BND_WR_LAT].window;
  assign o_wr_valid      = bt_pipe_r[WR_LAT].valid;
  assign o_wr_valid_last = bt_pipe_r[WR_LAT].valid_last;
  assign o_wr_step       = bt_pipe_r[WR_LAT].step;
  assign o_wr_punct      = (rate_r == RATE_2_3) && bt_pipe_r[WR_LAT].step[0];

`ifndef SYNTHESIS
  // returned reads and forward steps
  step_t returned_r;
  step_t forward_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || accept) begin
      returned_r <= '0;
      forward_r  <= '0;
    end else begin
      if (o_ret_valid) returned_r <= returned_r + 1'b1;
      if (ws_we_r) forward_r <= forward_r + 1'b1;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy)
  else $error("outer pass started while busy");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_valid && !$past(
      o_rd_valid
  ) |-> o_rd_step == '0)
  else $error("outer read sequence does not start at step 0");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_valid && $past(
      o_rd_valid
  ) |-> o_rd_step == $past(
      o_rd_step
  ) + 1'b1)
  else $error("outer read step did not advance by one");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_valid |-> o_rd_step < pass_len)
  else $error("outer read past the segment");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_valid |-> o_wr_step < returned_r)
  else $error("outer write to step %0d whose read has not returned", o_wr_step);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ws_re |-> bt_step_r < forward_r)
  else $error("outer backward recursion overtook the forward recursion");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_r |-> !o_busy && !o_rd_valid)
  else $error("outer pass done with work left");
`endif

endmodule
