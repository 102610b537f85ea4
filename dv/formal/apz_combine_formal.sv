module apz_combine_formal
  import apz_pkg::*;
#(
    parameter int unsigned N_APERTURE  = 2,
    parameter int unsigned SKEW_BEATS  = 8,
    parameter int unsigned FORCE_BEATS = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [N_APERTURE-1:0]                 i_ap_tvalid,
    input logic [N_APERTURE-1:0][    BEAT_W-1:0] i_ap_tdata,
    input logic [N_APERTURE-1:0][AP_TUSER_W-1:0] i_ap_tuser,

    input logic                       i_restart,
    input logic      [N_APERTURE-1:0] i_cfg_enable,
    input ap_delay_t [N_APERTURE-1:0] i_cfg_delay
);

  localparam int unsigned NUM_W = BEAT_NUM_W;
  localparam int unsigned IDX_W = $clog2(SKEW_BEATS);
  localparam int unsigned SHIFT_W = $clog2(LANES);
  localparam int unsigned RUN_W = $clog2(AP_ABSENT_RUN + 1);

  typedef logic [NUM_W-1:0] num_t;
  typedef logic [BEAT_W-1:0] data_t;
  typedef logic [LANES-1:0] mask_t;
  typedef logic [SHIFT_W-1:0] shift_t;
  typedef logic [AP_DELAY_W-SHIFT_W-1:0] delay_beats_t;

  logic  [N_APERTURE-1:0] ap_tready;
  logic                   out_valid;
  num_t                   out_num;
  data_t [N_APERTURE-1:0] out_data;
  mask_t [N_APERTURE-1:0] out_erased;
  logic  [N_APERTURE-1:0] out_absent;
  logic  [N_APERTURE-1:0] out_absent_now;
  logic  [N_APERTURE-1:0] out_ev_late;
  logic  [N_APERTURE-1:0] out_ev_absent;
  logic  [N_APERTURE-1:0] out_ev_absent_run;

  apz_combine #(
      .N_APERTURE (N_APERTURE),
      .SKEW_BEATS (SKEW_BEATS),
      .FORCE_BEATS(FORCE_BEATS)
  ) u_comb (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ap_tvalid    (i_ap_tvalid),
      .o_ap_tready    (ap_tready),
      .i_ap_tdata     (i_ap_tdata),
      .i_ap_tuser     (i_ap_tuser),
      .i_restart      (i_restart),
      .i_cfg_enable   (i_cfg_enable),
      .i_cfg_delay    (i_cfg_delay),
      .o_valid        (out_valid),
      .o_beat_num     (out_num),
      .o_data         (out_data),
      .o_erased       (out_erased),
      .o_absent       (out_absent),
      .o_absent_now   (out_absent_now),
      .o_ev_late      (out_ev_late),
      .o_ev_absent    (out_ev_absent),
      .o_ev_absent_run(out_ev_absent_run)
  );

  // reset in the first four cycles, which fill the configuration and stage registers that have
  // no reset before any check
  logic [2:0] start_r = '0;
  logic       started_r;

  always_ff @(posedge i_clk) begin
    if (!started_r) start_r <= start_r + 1'b1;
  end

  assign started_r = (start_r == 3'd4);

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  function automatic logic behind(input num_t x, input num_t y);
    num_t diff;
    diff = x - y;
    return diff[NUM_W-1];
  endfunction

  function automatic logic ahead(input num_t x, input num_t y);
    num_t diff;
    diff = x - y;
    return !diff[NUM_W-1] && (diff != '0);
  endfunction

  // lane l of a beat moved to lane l + shift, as the buffer holds it
  function automatic logic [BEAT_W+LANES-1:0] moved(input data_t data, input mask_t mask,
                                                    input shift_t shift);
    data_t  moved_data;
    mask_t  moved_mask;
    shift_t src;
    for (int l = 0; l < LANES; l++) begin
      src = shift_t'(l) - shift;
      moved_data[l*COUNT_W+:COUNT_W] = data[src*COUNT_W+:COUNT_W];
      moved_mask[l] = mask[src];
    end
    return {moved_mask, moved_data};
  endfunction

  // configuration as the rules take it
  logic [N_APERTURE-1:0] cfg_enable_r;
  logic [N_APERTURE-1:0][AP_DELAY_W-1:0] cfg_delay_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      cfg_enable_r <= i_cfg_enable;
      cfg_delay_r  <= i_cfg_delay;
    end
  end

  // input beats delayed by two cycles, so that the rules act where the decision stage does
  logic         [N_APERTURE-1:0] present0;
  num_t         [N_APERTURE-1:0] num0;
  logic         [N_APERTURE-1:0] present1_r;
  num_t         [N_APERTURE-1:0] num1_r;
  data_t        [N_APERTURE-1:0] data1_r;
  mask_t        [N_APERTURE-1:0] mask1_r;
  logic         [N_APERTURE-1:0] enable1_r;
  shift_t       [N_APERTURE-1:0] shift1_r;
  delay_beats_t [N_APERTURE-1:0] delay1_r;
  logic                          restart1_r;
  logic         [N_APERTURE-1:0] present2_r;
  num_t         [N_APERTURE-1:0] num2_r;
  data_t        [N_APERTURE-1:0] data2_r;
  mask_t        [N_APERTURE-1:0] mask2_r;
  logic         [N_APERTURE-1:0] enable2_r;
  shift_t       [N_APERTURE-1:0] shift2_r;
  delay_beats_t [N_APERTURE-1:0] delay2_r;
  logic                          restart2_r;

  always_comb begin
    for (int a = 0; a < N_APERTURE; a++) begin
      present0[a] = i_rst_n && i_ap_tvalid[a] && cfg_enable_r[a];
      num0[a] = i_ap_tuser[a][AP_TUSER_W-1-:NUM_W] + NUM_W'(cfg_delay_r[a][AP_DELAY_W-1:SHIFT_W]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      present1_r <= '0;
      present2_r <= '0;
      restart1_r <= 1'b0;
      restart2_r <= 1'b0;
    end else begin
      present1_r <= present0;
      present2_r <= present1_r;
      restart1_r <= i_restart;
      restart2_r <= restart1_r;
    end
    for (int a = 0; a < N_APERTURE; a++) begin
      num1_r[a]    <= num0[a];
      data1_r[a]   <= i_ap_tdata[a];
      mask1_r[a]   <= i_ap_tuser[a][LANES-1:0];
      enable1_r[a] <= cfg_enable_r[a];
      shift1_r[a]  <= cfg_delay_r[a][SHIFT_W-1:0];
      delay1_r[a]  <= cfg_delay_r[a][AP_DELAY_W-1:SHIFT_W];
    end
    num2_r    <= num1_r;
    data2_r   <= data1_r;
    mask2_r   <= mask1_r;
    enable2_r <= enable1_r;
    shift2_r  <= shift1_r;
    delay2_r  <= delay1_r;
  end

  // the rules, one step a cycle
  logic                                    m_next_valid_r;
  num_t                                    m_next_r;
  logic   [N_APERTURE-1:0]                 m_last_valid_r;
  num_t   [N_APERTURE-1:0]                 m_last_r;
  logic   [N_APERTURE-1:0][SKEW_BEATS-1:0] m_held_r;
  num_t   [N_APERTURE-1:0][SKEW_BEATS-1:0] m_num_r;
  data_t  [N_APERTURE-1:0][SKEW_BEATS-1:0] m_data_r;
  mask_t  [N_APERTURE-1:0][SKEW_BEATS-1:0] m_mask_r;
  logic   [N_APERTURE-1:0]                 m_prev_valid_r;
  data_t  [N_APERTURE-1:0]                 m_prev_data_r;
  mask_t  [N_APERTURE-1:0]                 m_prev_mask_r;
  shift_t [N_APERTURE-1:0]                 m_prev_shift_r;
  logic   [N_APERTURE-1:0][     RUN_W-1:0] m_run_r;
  logic   [N_APERTURE-1:0]                 m_absent_now_r;

  logic                                    m_next_valid;
  num_t                                    m_next;
  logic                                    m_first_valid;
  num_t                                    m_first;
  logic   [N_APERTURE-1:0]                 m_last_valid;
  num_t   [N_APERTURE-1:0]                 m_last;
  logic   [N_APERTURE-1:0][SKEW_BEATS-1:0] m_held;
  logic   [N_APERTURE-1:0]                 m_store;
  logic   [N_APERTURE-1:0]                 m_late;
  logic   [N_APERTURE-1:0]                 m_stored;
  logic                                    m_all;
  logic                                    m_any_force;
  logic                                    m_leave;
  data_t  [N_APERTURE-1:0]                 m_cur_data;
  mask_t  [N_APERTURE-1:0]                 m_cur_mask;
  data_t  [N_APERTURE-1:0]                 m_out_data;
  mask_t  [N_APERTURE-1:0]                 m_out_mask;
  logic   [N_APERTURE-1:0]                 m_absent;
  logic   [N_APERTURE-1:0]                 m_absent_now;
  logic   [N_APERTURE-1:0]                 m_run_event;
  logic   [N_APERTURE-1:0][     RUN_W-1:0] m_run;
  num_t                                    diff;
  int                                      src;

  always_comb begin
    // first beats define the timebase, the earliest in aperture order
    m_first_valid = 1'b0;
    m_first = '0;
    for (int a = 0; a < N_APERTURE; a++) begin
      if (present2_r[a] && (!m_first_valid || behind(num2_r[a], m_first))) begin
        m_first_valid = 1'b1;
        m_first = num2_r[a];
      end
    end
    m_next_valid = m_next_valid_r;
    m_next = m_next_r;
    if (!m_next_valid_r && m_first_valid) begin
      m_next_valid = 1'b1;
      m_next = m_first;
    end

    // each beat: late behind its last number, else stored in the window
    m_last_valid = m_last_valid_r;
    m_last = m_last_r;
    m_held = m_held_r;
    m_store = '0;
    m_late = '0;
    for (int a = 0; a < N_APERTURE; a++) begin
      diff = num2_r[a] - m_next;
      if (present2_r[a]) begin
        if (m_last_valid_r[a] && !ahead(num2_r[a], m_last_r[a])) begin
          m_late[a] = 1'b1;
        end else begin
          m_last_valid[a] = 1'b1;
          m_last[a] = num2_r[a];
          if (diff < num_t'(SKEW_BEATS) && !(m_held_r[a][IDX_W'(num2_r[a])] &&
                                            m_num_r[a][IDX_W'(num2_r[a])] == num2_r[a])) begin
            m_store[a] = 1'b1;
            m_held[a][IDX_W'(num2_r[a])] = 1'b1;
          end else begin
            m_late[a] = 1'b1;
          end
        end
      end
    end

    // the next number leaves when every enabled aperture has it or is past it, or the undelayed
    // number of one is far past
    m_all = 1'b1;
    m_any_force = 1'b0;
    for (int a = 0; a < N_APERTURE; a++) begin
      m_stored[a] = (m_store[a] && num2_r[a] == m_next) ||
          (m_held_r[a][IDX_W'(m_next)] && m_num_r[a][IDX_W'(m_next)] == m_next);
      diff = m_last[a] - NUM_W'(delay2_r[a]) - m_next;
      if (enable2_r[a] && !(m_stored[a] || (m_last_valid[a] && ahead(m_last[a], m_next)))) begin
        m_all = 1'b0;
      end
      if (enable2_r[a] && m_last_valid[a] && !diff[NUM_W-1] && diff >= num_t'(FORCE_BEATS)) begin
        m_any_force = 1'b1;
      end
    end
    m_leave = m_next_valid && (m_all || m_any_force);

    // combined beat: lanes from the beat and from the one before it
    for (int a = 0; a < N_APERTURE; a++) begin
      m_cur_data[a] = '0;
      m_cur_mask[a] = '1;
      if (m_store[a] && num2_r[a] == m_next) begin
        m_cur_data[a] = data2_r[a];
        m_cur_mask[a] = mask2_r[a];
      end else if (m_stored[a]) begin
        m_cur_data[a] = m_data_r[a][IDX_W'(m_next)];
        m_cur_mask[a] = m_mask_r[a][IDX_W'(m_next)];
      end
      for (int l = 0; l < LANES; l++) begin
        if (l >= int'(shift2_r[a])) begin
          src = l - int'(shift2_r[a]);
          m_out_data[a][l*COUNT_W+:COUNT_W] = m_cur_data[a][src*COUNT_W+:COUNT_W];
          m_out_mask[a][l] = m_cur_mask[a][src];
        end else begin
          src = LANES + l - int'(shift2_r[a]);
          m_out_data[a][l*COUNT_W+:COUNT_W] =
              m_prev_valid_r[a] ? m_prev_data_r[a][src*COUNT_W+:COUNT_W] : '0;
          m_out_mask[a][l] = !m_prev_valid_r[a] || m_prev_mask_r[a][src];
        end
      end
      if (!enable2_r[a]) begin
        m_out_data[a] = '0;
        m_out_mask[a] = '1;
      end
      m_absent[a] = enable2_r[a] && !m_stored[a];
      m_run[a] = m_run_r[a];
      m_run_event[a] = 1'b0;
      m_absent_now[a] = m_absent_now_r[a];
      if (m_leave) begin
        m_absent_now[a] = m_absent[a];
        if (!m_absent[a]) m_run[a] = '0;
        else if (m_run_r[a] != RUN_W'(AP_ABSENT_RUN)) m_run[a] = m_run_r[a] + 1'b1;
        m_run_event[a] = m_absent[a] && m_run_r[a] == RUN_W'(AP_ABSENT_RUN - 1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart2_r) begin
      m_next_valid_r <= 1'b0;
      m_last_valid_r <= '0;
      m_held_r       <= '0;
      m_prev_valid_r <= '0;
    end else begin
      m_next_valid_r <= m_next_valid;
      m_last_valid_r <= m_last_valid;
      m_held_r       <= m_held;
      if (m_leave) begin
        m_prev_valid_r <= m_stored;
        for (int a = 0; a < N_APERTURE; a++) m_held_r[a][IDX_W'(m_next)] <= 1'b0;
      end
    end
    if (!i_rst_n) begin
      m_run_r        <= '0;
      m_absent_now_r <= '0;
    end else if (restart2_r) begin
      m_run_r        <= '0;
      m_absent_now_r <= '0;
    end else begin
      m_run_r        <= m_run;
      m_absent_now_r <= m_absent_now;
    end
    m_next_r <= m_leave ? m_next + 1'b1 : m_next;
    m_last_r <= m_last;
    for (int a = 0; a < N_APERTURE; a++) begin
      if (m_store[a]) begin
        m_num_r[a][IDX_W'(num2_r[a])]  <= num2_r[a];
        m_data_r[a][IDX_W'(num2_r[a])] <= data2_r[a];
        m_mask_r[a][IDX_W'(num2_r[a])] <= mask2_r[a];
      end
      if (m_leave) begin
        m_prev_data_r[a]  <= m_cur_data[a];
        m_prev_mask_r[a]  <= m_cur_mask[a];
        m_prev_shift_r[a] <= shift2_r[a];
      end
    end
  end

  // the rules' results, two cycles on to the ports
  logic                   q1_leave_r;
  num_t                   q1_num_r;
  data_t [N_APERTURE-1:0] q1_data_r;
  mask_t [N_APERTURE-1:0] q1_mask_r;
  logic  [N_APERTURE-1:0] q1_absent_r;
  logic  [N_APERTURE-1:0] q1_absent_now_r;
  logic  [N_APERTURE-1:0] q1_late_r;
  logic  [N_APERTURE-1:0] q1_run_r;
  logic                   q2_leave_r;
  num_t                   q2_num_r;
  data_t [N_APERTURE-1:0] q2_data_r;
  mask_t [N_APERTURE-1:0] q2_mask_r;
  logic  [N_APERTURE-1:0] q2_absent_r;
  logic  [N_APERTURE-1:0] q2_absent_now_r;
  logic  [N_APERTURE-1:0] q2_late_r;
  logic  [N_APERTURE-1:0] q2_run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q1_leave_r      <= 1'b0;
      q1_absent_r     <= '0;
      q1_absent_now_r <= '0;
      q1_late_r       <= '0;
      q1_run_r        <= '0;
      q2_leave_r      <= 1'b0;
      q2_absent_r     <= '0;
      q2_absent_now_r <= '0;
      q2_late_r       <= '0;
      q2_run_r        <= '0;
    end else begin
      q1_leave_r      <= m_leave;
      q1_absent_r     <= m_leave ? m_absent : '0;
      q1_absent_now_r <= m_absent_now;
      q1_late_r       <= m_late;
      q1_run_r        <= m_run_event;
      q2_leave_r      <= q1_leave_r;
      q2_absent_r     <= q1_absent_r;
      q2_absent_now_r <= q1_absent_now_r;
      q2_late_r       <= q1_late_r;
      q2_run_r        <= q1_run_r;
    end
    q1_num_r  <= m_next;
    q1_data_r <= m_out_data;
    q1_mask_r <= m_out_mask;
    q2_num_r  <= q1_num_r;
    q2_data_r <= q1_data_r;
    q2_mask_r <= q1_mask_r;
  end

  // the output stage's copies of the held beat and the run counts, a cycle behind the rules
  logic   [N_APERTURE-1:0]            q_prev_valid_r;
  data_t  [N_APERTURE-1:0]            q_prev_data_r;
  mask_t  [N_APERTURE-1:0]            q_prev_mask_r;
  shift_t [N_APERTURE-1:0]            q_prev_shift_r;
  logic   [N_APERTURE-1:0][RUN_W-1:0] q_run_r;
  logic   [N_APERTURE-1:0]            q_absent_now_r;
  logic   [N_APERTURE-1:0]            q1_present_r;
  data_t  [N_APERTURE-1:0]            q1_cur_data_r;
  mask_t  [N_APERTURE-1:0]            q1_cur_mask_r;
  logic   [N_APERTURE-1:0]            q1_enable_r;
  shift_t [N_APERTURE-1:0]            q1_shift_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_prev_valid_r <= '0;
      q_run_r        <= '0;
      q_absent_now_r <= '0;
    end else begin
      q_prev_valid_r <= m_prev_valid_r;
      q_run_r        <= m_run_r;
      q_absent_now_r <= m_absent_now_r;
    end
    q_prev_data_r <= m_prev_data_r;
    q_prev_mask_r <= m_prev_mask_r;
    q_prev_shift_r <= m_prev_shift_r;
    q1_present_r  <= m_stored;
    q1_cur_data_r <= m_cur_data;
    q1_cur_mask_r <= m_cur_mask;
    q1_enable_r   <= enable2_r;
    q1_shift_r    <= shift2_r;
  end

  logic q_restart3_r;
  logic q_restart4_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_restart3_r <= 1'b0;
      q_restart4_r <= 1'b0;
    end else begin
      q_restart3_r <= restart2_r;
      q_restart4_r <= q_restart3_r;
    end
  end

  // the combiner's own check registers against the rules a cycle and two cycles behind
  logic q_check_r;
  logic q_next_valid1_r;
  logic q_timebase1_r;
  logic q_timebase2_r;
  num_t q_next1_r;
  num_t q_next2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_check_r       <= 1'b0;
      q_next_valid1_r <= 1'b0;
      q_timebase1_r   <= 1'b0;
      q_timebase2_r   <= 1'b0;
    end else begin
      q_check_r       <= !restart2_r;
      q_next_valid1_r <= m_next_valid;
      q_timebase1_r   <= m_next_valid_r;
      q_timebase2_r   <= q_timebase1_r;
    end
    q_next1_r <= m_next_r;
    q_next2_r <= q_next1_r;
  end

  // the configuration changes only behind a restart or a reset, which ends an epoch
  logic epoch1_r;
  logic epoch2_r;
  logic epoch3_r;
  logic epoch4_r;
  logic reset1_r;
  logic reset2_r;

  always_ff @(posedge i_clk) begin
    epoch1_r <= !i_rst_n || i_restart;
    epoch2_r <= epoch1_r;
    epoch3_r <= epoch2_r;
    epoch4_r <= epoch3_r;
    reset1_r <= !i_rst_n;
    reset2_r <= reset1_r;
  end

  // the ports against the rules
  always_comb begin
    if (i_rst_n && started_r) begin
      f_valid : assert (out_valid == q2_leave_r);
      if (q2_leave_r) f_num : assert (out_num == q2_num_r);
      if (q2_leave_r) f_data : assert (out_data == q2_data_r && out_erased == q2_mask_r);
      f_absent : assert (out_absent == q2_absent_r && out_ev_absent == q2_absent_r);
      f_late : assert (out_ev_late == q2_late_r);
      f_absent_now : assert (out_absent_now == q2_absent_now_r);
      f_absent_run : assert (out_ev_absent_run == q2_run_r);
      f_ready : assert (ap_tready == '1);
    end
  end

  // proof aids: the pipeline registers of the combiner hold the delayed beats, those without a
  // reset checked from the cycle after the reset cycle that filled them
  always_comb begin
    if (start_r != 3'd0) begin
      f_cfg : assert (u_comb.enable_r == cfg_enable_r && u_comb.delay_r == cfg_delay_r);
    end
    if (started_r) begin
      f_restart : assert (u_comb.restart1_r == restart1_r && u_comb.restart2_r == restart2_r);
      f_next :
      assert (u_comb.next_valid_r == m_next_valid_r &&
                       (!m_next_valid_r || u_comb.next_r == m_next_r));
      f_define :
      assert (u_comb.define2_r == (!m_next_valid_r && m_first_valid) &&
                         (!u_comb.define2_r || u_comb.first_num2_r == m_first));
      f_out_leave :
      assert (u_comb.out_leave_r == q1_leave_r && (!q1_leave_r || u_comb.out_num_r == q1_num_r));
      f_model : assert (m_next_valid_r || (m_last_valid_r == '0 && m_held_r == '0));
      f_check :
      assert (u_comb.check_r == q_check_r && u_comb.leave_check_r == q1_leave_r &&
                        u_comb.next_valid_prev_r == q_next_valid1_r &&
                        (!q_next_valid1_r || u_comb.next_prev_r == q1_num_r));
      f_reset :
      assert ((!reset1_r || (!q1_leave_r && !q2_leave_r && !m_next_valid_r &&
                                       !q_timebase1_r && !q_next_valid1_r)) &&
                        (!reset2_r || (!q2_leave_r && !q_timebase2_r && !m_next_valid_r)) &&
                        (!epoch3_r || m_prev_valid_r == '0) && (!epoch4_r || q_prev_valid_r == '0));
      f_out_next :
      assert ((reset1_r || reset2_r || q_next1_r == q2_num_r + NUM_W'(q2_leave_r)) &&
                           (reset1_r || m_next_r == q1_num_r + NUM_W'(q1_leave_r)) &&
                           (!q_timebase1_r || q1_num_r == q2_num_r + NUM_W'(q2_leave_r)));
      f_out_last :
      assert (!u_comb.out_seen_r || (q_timebase2_r && u_comb.out_last_r + 1'b1 == q_next2_r));
      f_restart_out :
      assert (u_comb.restart3_r == q_restart3_r && u_comb.restart4_r == q_restart4_r);
    end
  end

  for (genvar a = 0; a < N_APERTURE; a++) begin : g_aid
    always_comb begin
      if (start_r >= 3'd2) begin
        f_stage1 :
        assert (u_comb.g_lane[a].u_lane.present1_r == present1_r[a] &&
                           u_comb.g_lane[a].u_lane.num1_r == num1_r[a] &&
                           u_comb.g_lane[a].u_lane.undelayed1_r ==
                           num1_r[a] - NUM_W'(delay1_r[a]) &&
                           u_comb.g_lane[a].u_lane.entry1_r ==
                           moved(
            data1_r[a], mask1_r[a], shift1_r[a]
        ) && u_comb.g_lane[a].u_lane.enable1_r == enable1_r[a] &&
            u_comb.g_lane[a].u_lane.shift1_r == shift1_r[a]);
      end
      if (start_r >= 3'd3) begin
        f_stage2 :
        assert (u_comb.g_lane[a].u_lane.present2_r == present2_r[a] &&
                           u_comb.g_lane[a].u_lane.num2_r == num2_r[a] &&
                           u_comb.g_lane[a].u_lane.undelayed2_r ==
                           num2_r[a] - NUM_W'(delay2_r[a]) &&
                           u_comb.g_lane[a].u_lane.entry2_r ==
                           moved(
            data2_r[a], mask2_r[a], shift2_r[a]
        ) && u_comb.g_lane[a].u_lane.enable2_r == enable2_r[a] &&
            u_comb.g_lane[a].u_lane.shift2_r == shift2_r[a]);
      end
      if (started_r) begin
        f_epoch :
        assert ((epoch1_r || (enable1_r[a] == cfg_enable_r[a] &&
                                        shift1_r[a] == cfg_delay_r[a][SHIFT_W-1:0] &&
                                        delay1_r[a] == cfg_delay_r[a][AP_DELAY_W-1:SHIFT_W])) &&
                          (epoch2_r || (enable2_r[a] == enable1_r[a] &&
                                        shift2_r[a] == shift1_r[a] &&
                                        delay2_r[a] == delay1_r[a])) &&
                          (epoch3_r || (q1_enable_r[a] == enable2_r[a] &&
                                        q1_shift_r[a] == shift2_r[a])));
        f_prev_shift :
        assert ((!m_prev_valid_r[a] || m_prev_shift_r[a] == shift2_r[a]) &&
                               (!q_prev_valid_r[a] || q_prev_shift_r[a] == q1_shift_r[a]));
        f_enabled :
        assert ((!present1_r[a] || enable1_r[a]) && (!present2_r[a] || enable2_r[a]) &&
                            (enable2_r[a] || (!m_last_valid_r[a] && m_held_r[a] == '0)));
        f_last :
        assert (u_comb.g_lane[a].u_lane.last_valid_r == m_last_valid_r[a] &&
                         (!m_last_valid_r[a] || (u_comb.g_lane[a].u_lane.last_r == m_last_r[a] &&
                                                 u_comb.g_lane[a].u_lane.last_undelayed_r ==
                                                 m_last_r[a] - NUM_W'(delay2_r[a]))));
        f_held : assert (u_comb.g_lane[a].u_lane.valid_r == m_held_r[a]);
        if (present2_r[a] && m_next_valid) begin
          f_diff :
          assert (u_comb.g_lane[a].u_lane.diff == num2_r[a] - m_next &&
                           u_comb.g_lane[a].u_lane.undelayed_diff ==
                           num2_r[a] - NUM_W'(delay2_r[a]) - m_next);
        end
        if (present2_r[a] && m_last_valid_r[a]) begin
          f_after : assert (u_comb.g_lane[a].u_lane.after_last == ahead(num2_r[a], m_last_r[a]));
        end
        f_prev :
        assert (u_comb.g_lane[a].u_lane.prev_present_r == q_prev_valid_r[a] &&
                         (!q_prev_valid_r[a] || u_comb.g_lane[a].u_lane.prev_r ==
                          moved(
            q_prev_data_r[a], q_prev_mask_r[a], q_prev_shift_r[a]
        )));
        f_run :
        assert (u_comb.g_lane[a].u_lane.run_base == q_run_r[a] &&
                        u_comb.g_lane[a].u_lane.absent_now_base == q_absent_now_r[a]);
        f_stage3 :
        assert (u_comb.g_lane[a].u_lane.enable3_r == q1_enable_r[a] &&
                           u_comb.g_lane[a].u_lane.shift3_r == q1_shift_r[a]);
        if (q1_leave_r) begin
          f_current :
          assert (u_comb.g_lane[a].u_lane.current == moved(
              q1_cur_data_r[a], q1_cur_mask_r[a], q1_shift_r[a]
          ));
          f_combined :
          assert (u_comb.g_lane[a].u_lane.combined == {q1_mask_r[a], q1_data_r[a]} &&
                               u_comb.g_lane[a].u_lane.out_present_r == q1_present_r[a]);
        end
      end
    end

    for (genvar e = 0; e < SKEW_BEATS; e++) begin : g_entry
      always_comb begin
        if (started_r && m_held_r[a][e]) begin
          f_entry_num :
          assert (u_comb.g_lane[a].u_lane.shadow_r[e] == m_num_r[a][e] &&
                                IDX_W'(m_num_r[a][e]) == IDX_W'(e) &&
                                m_num_r[a][e] - m_next_r < num_t'(SKEW_BEATS));
          f_entry_data :
          assert (u_comb.g_lane[a].u_lane.u_buffer.g_flops.mem_r[e] == moved(
              m_data_r[a][e], m_mask_r[a][e], shift2_r[a]
          ));
        end
      end
    end
  end


endmodule
