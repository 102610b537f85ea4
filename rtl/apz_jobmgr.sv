module apz_jobmgr
  import apz_pkg::*;
  import apz_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // register requests
    input  logic        i_cfg_enable,
    input  logic        i_push,
    input  job_cfg_t    i_push_job,
    output logic        o_push_ready,
    input  logic        i_flush,
    input  logic        i_abort,
    input  job_t        i_abort_id,
    input  logic        i_soft_start,
    output job_status_t o_status,
    output logic        o_ev_job_end,
    output logic        o_ev_soft_done,

    // descriptors to the ingest
    output logic  o_desc_valid,
    output desc_t o_desc,
    input  logic  i_desc_take,

    // abort to the iteration controller
    output logic o_abort,
    output job_t o_abort_job,

    // soft reset handshake
    output logic o_soft_req,
    input  logic i_drained,
    output logic o_lost_valid,
    output seq_t o_lost_upto,

    // datapath reset, low in hard reset and during the soft-reset hold
    output logic o_dp_rst_n
);

  localparam int unsigned DP_RST_CYCLES = 4;
  localparam int unsigned HOLD_W = $clog2(DP_RST_CYCLES);

  // queue state
  job_cfg_t                      head_r;
  job_cfg_t                      head_nxt;
  job_cfg_t                      wait_r;
  job_cfg_t                      wait_nxt;
  logic        [            1:0] count_r;
  logic        [            1:0] count_nxt;
  logic                          gap_r;
  logic        [JOB_COUNT_W-1:0] accepted_r;
  logic        [JOB_COUNT_W-1:0] accepted_nxt;
  logic        [JOB_COUNT_W-1:0] remaining_r;
  logic        [JOB_COUNT_W-1:0] remaining_nxt;
  seq_t                          seq_r;

  // last ended job
  job_t                          last_job_r;
  job_end_e                      last_end_r;
  logic                          ended_r;

  // soft reset
  soft_state_e                   soft_state_r;
  soft_state_e                   soft_state_nxt;
  logic        [     HOLD_W-1:0] hold_r;
  logic                          dp_hold_r;
  seq_t                          lost_upto_r;

  // pulses
  logic                          abort_r;
  job_t                          abort_job_r;
  logic                          ev_job_end_r;

  logic                          head_valid;
  logic                          take;
  logic                          end_count;
  logic                          end_abort;
  logic                          end_flush;
  logic                          end_soft;
  logic                          end_head;
  job_end_e                      end_reason;
  logic                          soft_begin;
  logic                          load_head;

  if (!PARAMS_OK) begin : g_params_check
    $error("apz_jobmgr: build parameters out of range");
  end

  assign head_valid = (count_r != 2'd0);
  assign o_push_ready = (count_r != 2'd2);
  assign o_desc_valid = head_valid && i_cfg_enable && !gap_r && (soft_state_r == SOFT_IDLE);
  assign take = i_desc_take && o_desc_valid;

  assign o_desc.seq = seq_r;
  assign o_desc.job = head_r.job;
  assign o_desc.mode = head_r.mode;
  assign o_desc.rate = head_r.rate;
  assign o_desc.iter_limit = head_r.iter_limit;
  assign o_desc.early_stop = head_r.early_stop;
  assign o_desc.scale = head_r.scale;
  assign o_desc.erase = head_r.erase;
  assign o_desc.absent = '0;

  // end of the head job, count first
  assign soft_begin = i_soft_start && (soft_state_r == SOFT_IDLE);
  assign end_count = take && (head_r.count != '0) && (remaining_r == JOB_COUNT_W'(1));
  assign end_abort = head_valid && i_abort && (i_abort_id == head_r.job);
  assign end_flush = head_valid && i_flush;
  assign end_soft = head_valid && soft_begin;
  assign end_head = end_count || end_abort || end_flush || end_soft;

  always_comb begin
    if (end_count) begin
      end_reason = END_COUNT;
    end else if (end_abort) begin
      end_reason = END_ABORT;
    end else if (end_flush) begin
      end_reason = END_FLUSH;
    end else begin
      end_reason = END_SOFT;
    end
  end

  // queue update
  always_comb begin
    head_nxt  = head_r;
    wait_nxt  = wait_r;
    count_nxt = count_r;
    load_head = 1'b0;

    if (end_head) begin
      if (count_r == 2'd2) begin
        head_nxt  = wait_r;
        count_nxt = 2'd1;
        load_head = 1'b1;
      end else if (i_push) begin
        head_nxt  = i_push_job;
        count_nxt = 2'd1;
        load_head = 1'b1;
      end else begin
        count_nxt = 2'd0;
      end
    end else if (i_push && o_push_ready) begin
      if (count_r == 2'd0) begin
        head_nxt  = i_push_job;
        load_head = 1'b1;
      end else begin
        wait_nxt = i_push_job;
      end
      count_nxt = count_r + 2'd1;
    end
  end

  // codewords of the head job
  always_comb begin
    accepted_nxt  = accepted_r;
    remaining_nxt = remaining_r;
    if (end_head || (count_r == 2'd0)) begin
      accepted_nxt = '0;
    end else if (take) begin
      accepted_nxt = accepted_r + JOB_COUNT_W'(1);
    end
    if (load_head) begin
      remaining_nxt = head_nxt.count;
    end else if (take) begin
      remaining_nxt = remaining_r - JOB_COUNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r      <= '0;
      wait_r      <= '0;
      count_r     <= 2'd0;
      gap_r       <= 1'b0;
      accepted_r  <= '0;
      remaining_r <= '0;
      seq_r       <= '0;
    end else begin
      head_r      <= head_nxt;
      wait_r      <= wait_nxt;
      count_r     <= count_nxt;
      gap_r       <= end_head;
      accepted_r  <= accepted_nxt;
      remaining_r <= remaining_nxt;
      if (i_desc_take) begin
        seq_r <= seq_r + SEQ_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_job_r   <= '0;
      last_end_r   <= END_COUNT;
      ended_r      <= 1'b0;
      ev_job_end_r <= 1'b0;
      abort_r      <= 1'b0;
      abort_job_r  <= '0;
    end else begin
      if (end_head) begin
        last_job_r <= head_r.job;
        last_end_r <= end_reason;
        ended_r    <= 1'b1;
      end
      ev_job_end_r <= end_head;
      abort_r      <= i_abort;
      if (i_abort) begin
        abort_job_r <= i_abort_id;
      end
    end
  end

  assign o_abort = abort_r;
  assign o_abort_job = abort_job_r;
  assign o_ev_job_end = ev_job_end_r;

  // soft reset sequence
  always_comb begin
    soft_state_nxt = soft_state_r;
    case (soft_state_r)
      SOFT_IDLE: begin
        if (soft_begin) begin
          soft_state_nxt = SOFT_STOP;
        end
      end
      SOFT_STOP: soft_state_nxt = SOFT_DRAIN;
      SOFT_DRAIN: begin
        if (i_drained) begin
          soft_state_nxt = SOFT_HOLD;
        end
      end
      SOFT_HOLD: begin
        if (hold_r == HOLD_W'(DP_RST_CYCLES - 1)) begin
          soft_state_nxt = SOFT_LOST;
        end
      end
      SOFT_LOST: soft_state_nxt = SOFT_IDLE;
      default:   soft_state_nxt = SOFT_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      soft_state_r <= SOFT_IDLE;
      hold_r       <= '0;
      dp_hold_r    <= 1'b0;
      lost_upto_r  <= '0;
    end else begin
      soft_state_r <= soft_state_nxt;
      dp_hold_r    <= (soft_state_nxt == SOFT_HOLD);
      if (soft_state_r == SOFT_HOLD) begin
        hold_r <= hold_r + HOLD_W'(1);
      end else begin
        hold_r <= '0;
      end
      if (soft_state_r == SOFT_STOP) begin
        lost_upto_r <= seq_r;
      end
    end
  end

  assign o_soft_req = (soft_state_r == SOFT_DRAIN) || (soft_state_r == SOFT_HOLD);
  assign o_lost_valid = (soft_state_r == SOFT_LOST);
  assign o_lost_upto = lost_upto_r;
  assign o_ev_soft_done = (soft_state_r == SOFT_LOST);
  assign o_dp_rst_n = i_rst_n && !dp_hold_r;

  // software view
  assign o_status.count = count_r;
  assign o_status.head_job = head_valid ? head_r.job : '0;
  assign o_status.accepted = accepted_r;
  assign o_status.last_job = last_job_r;
  assign o_status.last_end = last_end_r;
  assign o_status.ended = ended_r;
  assign o_status.next_seq = seq_r;
  assign o_status.soft_busy = (soft_state_r != SOFT_IDLE);

`ifndef SYNTHESIS
  localparam int unsigned SOFT_FIXED = DP_RST_CYCLES + 2;

  logic        desc_valid_prev_r;
  logic        take_prev_r;
  desc_t       desc_prev_r;
  logic        soft_req_prev_r;
  seq_t        lost_upto_prev_r;
  logic        dp_hold_prev_r;
  logic        drained_prev_r;
  logic        end_head_prev_r;
  logic  [2:0] hold_run_r;
  logic  [3:0] soft_fixed_r;

  // the previous-cycle flags are reset, so a reset of one cycle leaves no stale antecedent
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_valid_prev_r <= 1'b0;
      take_prev_r       <= 1'b0;
      soft_req_prev_r   <= 1'b0;
      dp_hold_prev_r    <= 1'b0;
      drained_prev_r    <= 1'b0;
      end_head_prev_r   <= 1'b0;
      hold_run_r        <= '0;
      soft_fixed_r      <= '0;
    end else begin
      desc_valid_prev_r <= o_desc_valid;
      take_prev_r       <= take;
      soft_req_prev_r   <= o_soft_req;
      dp_hold_prev_r    <= dp_hold_r;
      drained_prev_r    <= i_drained;
      end_head_prev_r   <= end_head;
      if (!dp_hold_r) hold_run_r <= '0;
      else if (hold_run_r != '1) hold_run_r <= hold_run_r + 1'b1;
      if (soft_state_r == SOFT_IDLE) soft_fixed_r <= '0;
      else if (soft_state_r != SOFT_DRAIN && soft_fixed_r != '1)
        soft_fixed_r <= soft_fixed_r + 1'b1;
    end
    desc_prev_r      <= o_desc;
    lost_upto_prev_r <= o_lost_upto;
  end

  // queue invariants
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= 2'd2);
  a_push_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_push || o_push_ready);
  a_push_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_push || ((i_push_job.iter_limit != '0) && (i_push_job.iter_limit <= ITER_W'(ITER_LIMIT_MAX))));
  a_empty_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (count_r != 2'd0) || (accepted_r == '0));
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(head_valid && (head_r.count != '0)) || (accepted_r + remaining_r == head_r.count));

  // descriptor handshake
  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_desc_take || o_desc_valid);
  a_desc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_desc_valid && desc_valid_prev_r && !take_prev_r) || (o_desc == desc_prev_r));
  a_seq_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_desc_valid && desc_valid_prev_r && take_prev_r) ||
      (o_desc.seq == desc_prev_r.seq + SEQ_W'(1)));
  a_gap_between_jobs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !end_head_prev_r || !o_desc_valid);

  // soft reset sequence
  a_no_accept_in_soft :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (soft_state_r == SOFT_IDLE) || !o_desc_valid);
  a_hold_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !dp_hold_r || (hold_run_r < 3'(DP_RST_CYCLES)));
  a_hold_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(dp_hold_prev_r && !dp_hold_r) || (hold_run_r == 3'(DP_RST_CYCLES)));
  a_lost_after_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(!dp_hold_r && dp_hold_prev_r) || o_lost_valid);
  a_req_until_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !dp_hold_r || o_soft_req);
  a_hold_after_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(dp_hold_r && !dp_hold_prev_r) || drained_prev_r);
  a_upto_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_soft_req && soft_req_prev_r) || (o_lost_upto == lost_upto_prev_r));

  // every codeword accepted before the soft reset falls in the lost range
  a_lost_upto_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_lost_valid || (o_lost_upto == seq_r));

  // apart from the wait for the drain, a soft reset takes DP_RST_CYCLES + 2 cycles
  a_soft_fixed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) soft_fixed_r <= 4'(SOFT_FIXED))
  else $error("apz_jobmgr: soft reset longer than its fixed steps");
`endif

endmodule
