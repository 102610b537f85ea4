module apz_ingest
  import apz_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // combined beats of every aperture
    input logic                                       i_cb_valid,
    input beat_num_t                                  i_cb_beat_num,
    input logic      [N_APERTURE_MAX-1:0][BEAT_W-1:0] i_cb_data,
    input logic      [N_APERTURE_MAX-1:0][ LANES-1:0] i_cb_erased,
    input ap_mask_t                                   i_cb_absent,
    input logic                                       i_restart,

    // loopback stream from the encoder
    input  logic              i_lb_tvalid,
    output logic              o_lb_tready,
    input  logic [BEAT_W-1:0] i_lb_tdata,

    // settings
    input logic                   i_cfg_loopback,
    input mode_thr_t              i_cfg_acq_thr,
    input mode_thr_t              i_cfg_lock_thr,
    input logic      [LOSS_W-1:0] i_cfg_loss_count,

    // next codeword descriptor
    input  logic  i_desc_valid,
    input  desc_t i_desc,
    output logic  o_desc_take,

    // room in the channel store
    input logic i_buf_free,

    // beats to the compressor
    output logic                                      o_fe_valid,
    output logic     [N_APERTURE_MAX-1:0][BEAT_W-1:0] o_fe_data,
    output logic     [N_APERTURE_MAX-1:0][ LANES-1:0] o_fe_erased,
    output ap_mask_t                                  o_fe_absent,
    output logic     [    BEAT_IDX_W-1:0]             o_fe_beat,
    output logic                                      o_fe_sym_last,
    output logic                                      o_fe_cw_first,
    output logic                                      o_fe_cw_last,
    output logic                                      o_fe_commit,
    output desc_t                                     o_fe_desc,
    output logic                                      o_fe_discard,
    output logic                                      o_fe_lost,

    // channel store reservation
    output logic o_cw_start,

    // status and counter events
    output sync_state_e o_sync_state,
    output beat_num_t   o_marker_beat,
    output logic        o_marker_valid,
    output logic        o_ev_drop_cw,
    output logic        o_ev_drop_beat,
    output logic        o_ev_lock,
    output logic        o_ev_loss
);

  localparam int unsigned FRAME_W = 15;
  localparam int unsigned INFLIGHT_W = 2;
  localparam int unsigned TAKE_WAIT_W = 2;

  // cycles between two descriptor takes, so that the job manager has advanced i_desc
  localparam logic [TAKE_WAIT_W-1:0] TAKE_GAP = 2'd2;

  // input select
  logic                                         lb_sel_r;
  logic                                         hold;
  logic                                         in_valid;
  logic        [N_APERTURE_MAX-1:0][BEAT_W-1:0] in_data;
  logic        [N_APERTURE_MAX-1:0][ LANES-1:0] in_erased;
  ap_mask_t                                     in_absent;
  beat_num_t                                    in_beat_num;
  logic                                         valid0_r;
  logic                                         valid1_r;
  logic        [N_APERTURE_MAX-1:0][BEAT_W-1:0] data0_r;
  logic        [N_APERTURE_MAX-1:0][ LANES-1:0] erased0_r;
  ap_mask_t                                     absent0_r;
  beat_num_t                                    beat_num0_r;
  logic        [    INFLIGHT_W-1:0]             inflight_r;
  logic        [    INFLIGHT_W-1:0]             inflight_nxt;

  // correlator output
  logic                                         beat_valid;
  logic        [N_APERTURE_MAX-1:0][BEAT_W-1:0] beat_data;
  logic        [N_APERTURE_MAX-1:0][ LANES-1:0] beat_erased;
  ap_mask_t                                     beat_absent;
  beat_num_t                                    marker_first;
  logic                                         hit_acq;
  logic                                         hit_lock;
  logic                                         clear;

  // frame geometry
  logic        [       FRAME_W-1:0]             frame_beats;
  logic        [       FRAME_W-1:0]             cw_beats;
  logic        [    BEAT_IDX_W-1:0]             beat_mask;
  logic        [         FRAME_W:0]             pos_ahead;

  // sync and codeword state
  sync_state_e                                  state_r;
  sync_state_e                                  state_nxt;
  mode_e                                        mode_r;
  mode_e                                        mode_nxt;
  logic        [       FRAME_W-1:0]             pos_r;
  logic        [       FRAME_W-1:0]             pos_nxt;
  logic        [        LOSS_W-1:0]             miss_r;
  logic        [        LOSS_W-1:0]             miss_nxt;
  logic        [        LOSS_W-1:0]             loss_limit;
  logic                                         cw_active_r;
  logic                                         cw_active_nxt;
  logic                                         cw_store_r;
  logic                                         cw_store_nxt;
  logic                                         cw_drop_r;
  logic                                         cw_drop_nxt;
  logic                                         provisional_r;
  logic                                         provisional_nxt;
  logic                                         take_provisional_r;
  logic                                         take_provisional_nxt;
  logic                                         take_locked_r;
  logic                                         take_locked_nxt;
  logic        [   TAKE_WAIT_W-1:0]             take_wait_r;
  logic        [   TAKE_WAIT_W-1:0]             take_wait_nxt;
  logic                                         desc_ok;
  logic                                         reacquire;
  logic                                         revert;
  logic                                         restart;
  logic                                         recheck_r;
  logic                                         recheck_nxt;
  logic                                         recheck_moved_r;
  logic                                         recheck_moved_nxt;
  logic        [       FRAME_W-1:0]             recheck_pos_r;
  logic        [       FRAME_W-1:0]             recheck_pos_nxt;
  logic                                         kept_r;
  logic                                         kept_nxt;
  logic        [       FRAME_W-1:0]             kept_pos_r;
  logic        [       FRAME_W-1:0]             kept_pos_nxt;
  beat_num_t                                    kept_first_r;
  beat_num_t                                    kept_first_nxt;
  logic                                         enter_kept;

  // order change and input switch
  logic                                         lb_prev_r;
  logic                                         lb_switch;
  logic        [     COMBINE_LAT:0]             ap_restart_r;
  logic                                         ap_restart;
  logic                                         input_restart;
  logic                                         mode_change;
  logic                                         keep_filling;
  logic                                         switch_mode;
  logic                                         finish_change;
  logic                                         change_pending_r;
  logic                                         change_pending_nxt;
  logic                                         chain_armed_r;
  logic                                         chain_armed_nxt;
  mode_e                                        corr_mode_r;
  mode_e                                        corr_mode_nxt;
  logic        [         FRAME_W:0]             chain_next_pos;
  logic                                         chain_restart;
  logic                                         settle_r;
  logic        [    BEAT_IDX_W-1:0]             data_index;

  // registered outputs
  logic                                         fe_valid_r;
  logic                                         fe_valid_nxt;
  logic        [N_APERTURE_MAX-1:0][BEAT_W-1:0] fe_data_r;
  logic        [N_APERTURE_MAX-1:0][ LANES-1:0] fe_erased_r;
  ap_mask_t                                     fe_absent_r;
  ap_mask_t                                     fe_absent_nxt;
  logic        [    BEAT_IDX_W-1:0]             fe_beat_r;
  logic        [    BEAT_IDX_W-1:0]             fe_beat_nxt;
  logic                                         fe_sym_last_r;
  logic                                         fe_sym_last_nxt;
  logic                                         fe_cw_first_r;
  logic                                         fe_cw_first_nxt;
  logic                                         fe_cw_last_r;
  logic                                         fe_cw_last_nxt;
  logic                                         commit_r;
  logic                                         commit_nxt;
  desc_t                                        desc_r;
  logic                                         discard_r;
  logic                                         discard_nxt;
  logic                                         lost_r;
  logic                                         lost_nxt;
  logic                                         start_r;
  logic                                         start_nxt;
  logic                                         drop_codeword_r;
  logic                                         drop_codeword_nxt;
  logic                                         drop_beat_r;
  logic                                         drop_beat_nxt;
  logic                                         lock_r;
  logic                                         lock_nxt;
  logic                                         loss_r;
  logic                                         loss_nxt;

  // alignment
  logic                                         marker_hit;
  logic                                         marker_set;
  logic                                         marker_valid_r;
  logic                                         marker_valid_nxt;
  beat_num_t                                    marker_beat_r;
  beat_num_t                                    marker_beat_nxt;

  // frame geometry
  always_comb begin
    frame_beats = FRAME_W'(mode_frame_beats(mode_r));
    cw_beats = FRAME_W'(mode_symbols(mode_r) * mode_beats_per_symbol(mode_r));
    beat_mask = BEAT_IDX_W'(mode_beats_per_symbol(mode_r) - 1);
  end

  // in loopback the encoder is held before the first beat of a codeword until a buffer is free,
  // and in SEARCH as well, because the beats behind a marker are taken before its hit is seen
  always_comb begin
    pos_ahead = {1'b0, pos_r} + (FRAME_W + 1)'(inflight_r);
    if (pos_ahead >= {1'b0, frame_beats}) pos_ahead = pos_ahead - {1'b0, frame_beats};
    hold = lb_sel_r && !i_buf_free && (state_r == SYNC_SEARCH || pos_ahead == (FRAME_W + 1)'(1));
  end

  assign o_lb_tready = i_rst_n && lb_sel_r && !hold;

  // the encoder's stream is aperture 0 alone, the other apertures are presented as not enabled
  always_comb begin
    if (lb_sel_r) begin
      in_valid = i_lb_tvalid && o_lb_tready;
      in_data = '0;
      in_data[0] = i_lb_tdata;
      in_erased = '1;
      in_erased[0] = '0;
      in_absent = '0;
      in_beat_num = '0;
    end else begin
      in_valid = i_cb_valid;
      in_data = i_cb_data;
      in_erased = i_cb_erased;
      in_absent = i_cb_absent;
      in_beat_num = i_cb_beat_num;
    end
  end

  // the combiner's restart reaches the ingest behind the last combined beat of the old setup
  assign ap_restart = ap_restart_r[COMBINE_LAT];
  assign input_restart = lb_switch || (ap_restart && !lb_sel_r);

  // beats in flight
  always_comb begin
    inflight_nxt = inflight_r;
    if (in_valid && !beat_valid) inflight_nxt = inflight_r + 1'b1;
    else if (!in_valid && beat_valid) inflight_nxt = inflight_r - 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lb_sel_r <= 1'b0;
      lb_prev_r <= 1'b0;
      valid0_r <= 1'b0;
      valid1_r <= 1'b0;
      settle_r <= 1'b0;
      inflight_r <= '0;
      ap_restart_r <= '0;
    end else begin
      lb_sel_r <= i_cfg_loopback;
      lb_prev_r <= lb_sel_r;
      valid0_r <= in_valid;
      valid1_r <= valid0_r;
      settle_r <= finish_change;
      inflight_r <= inflight_nxt;
      ap_restart_r <= {ap_restart_r[COMBINE_LAT-1:0], i_restart};
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_valid) begin
      data0_r <= in_data;
      erased0_r <= in_erased;
      absent0_r <= in_absent;
      beat_num0_r <= in_beat_num;
    end
  end

  // marker correlator
  apz_ingest_corr u_corr (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_mode        (corr_mode_r),
      .i_clear       (clear),
      .i_restart     (chain_restart),
      .i_acq_thr     (i_cfg_acq_thr),
      .i_lock_thr    (i_cfg_lock_thr),
      .i_beat_valid  (valid0_r),
      .i_beat_data   (data0_r),
      .i_beat_erased (erased0_r),
      .i_beat_absent (absent0_r),
      .i_beat_num    (beat_num0_r),
      .o_beat_valid  (beat_valid),
      .o_beat_data   (beat_data),
      .o_beat_erased (beat_erased),
      .o_beat_absent (beat_absent),
      .o_marker_first(marker_first),
      .o_hit_acq     (hit_acq),
      .o_hit_lock    (hit_lock)
  );

  assign loss_limit = (i_cfg_loss_count == '0) ? LOSS_W'(1) : i_cfg_loss_count;
  assign desc_ok = i_desc_valid && (i_desc.mode == mode_r);
  assign data_index = pos_r[BEAT_IDX_W-1:0] - 1'b1;

  // order change
  assign mode_change = i_desc_valid && (i_desc.mode != mode_r) && !change_pending_r;
  assign keep_filling = cw_active_r && cw_store_r && !provisional_r;
  assign switch_mode = mode_change && !keep_filling && !take_provisional_r && !take_locked_r;
  assign finish_change = change_pending_r && !keep_filling;
  assign lb_switch = lb_sel_r != lb_prev_r;

  // the beat after the last one of the old order starts the chain, unless the input itself changed
  assign chain_restart = chain_armed_r && !input_restart;

  always_comb begin
    state_nxt = state_r;
    mode_nxt = mode_r;
    corr_mode_nxt = corr_mode_r;
    pos_nxt = pos_r;
    miss_nxt = miss_r;
    cw_active_nxt = cw_active_r;
    cw_store_nxt = cw_store_r;
    cw_drop_nxt = cw_drop_r;
    provisional_nxt = provisional_r;
    take_provisional_nxt = take_provisional_r;
    take_locked_nxt = take_locked_r;
    take_wait_nxt = (take_wait_r != '0) ? take_wait_r - 1'b1 : take_wait_r;
    recheck_nxt = recheck_r;
    recheck_moved_nxt = recheck_moved_r;
    recheck_pos_nxt = recheck_pos_r;
    kept_nxt = kept_r;
    kept_pos_nxt = kept_pos_r;
    kept_first_nxt = kept_first_r;
    change_pending_nxt = change_pending_r;
    chain_armed_nxt = chain_armed_r && !valid0_r;
    clear = 1'b0;
    reacquire = 1'b0;
    revert = 1'b0;
    enter_kept = 1'b0;
    restart = 1'b0;
    marker_hit = 1'b0;

    fe_valid_nxt = 1'b0;
    fe_absent_nxt = fe_absent_r;
    fe_beat_nxt = data_index & beat_mask;
    fe_sym_last_nxt = (fe_beat_nxt == beat_mask);
    fe_cw_first_nxt = (pos_r == FRAME_W'(1));
    fe_cw_last_nxt = (pos_r == cw_beats);
    commit_nxt = 1'b0;
    discard_nxt = 1'b0;
    lost_nxt = 1'b0;
    start_nxt = 1'b0;
    drop_codeword_nxt = 1'b0;
    drop_beat_nxt = 1'b0;
    lock_nxt = 1'b0;
    loss_nxt = 1'b0;

    // descriptor takes, oldest first
    if (take_wait_r == '0 && take_provisional_r) begin
      take_provisional_nxt = 1'b0;
      if (desc_ok) begin
        commit_nxt = 1'b1;
        take_wait_nxt = TAKE_GAP;
      end else begin
        discard_nxt = 1'b1;
      end
    end else if (take_wait_r == '0 && take_locked_r) begin
      take_locked_nxt = 1'b0;
      if (desc_ok) begin
        commit_nxt = 1'b1;
        take_wait_nxt = TAKE_GAP;
      end else begin
        discard_nxt  = 1'b1;
        cw_store_nxt = 1'b0;
      end
    end

    if (input_restart) begin
      // new input or aperture setup: a filling accepted codeword is lost, a provisional one
      // leaves no record
      restart = 1'b1;
      clear   = 1'b1;
      if (provisional_r) discard_nxt = 1'b1;
      else lost_nxt = cw_active_nxt && cw_store_nxt;
      if (i_desc_valid) mode_nxt = i_desc.mode;
    end else if (finish_change) begin
      // the old order's last accepted codeword has ended, and the next beats are in the new one
      restart = 1'b1;
      clear = chain_armed_r;
      mode_nxt = corr_mode_r;
    end else if (switch_mode) begin
      restart = 1'b1;
      clear = 1'b1;
      mode_nxt = i_desc.mode;
      if (provisional_r) discard_nxt = 1'b1;
    end else begin
      // a provisional codeword is dropped as soon as no job accepts it
      if (provisional_r && !i_desc_valid) begin
        discard_nxt = 1'b1;
        provisional_nxt = 1'b0;
        if (cw_active_r && cw_store_r && state_r == SYNC_VERIFY) cw_store_nxt = 1'b0;
      end

      if (beat_valid) begin
        // marker checks
        case (state_r)
          SYNC_SEARCH: begin
            // the beat behind a finished order change may carry a hit of the old order
            if (hit_acq && !settle_r) reacquire = 1'b1;
          end
          SYNC_VERIFY: begin
            // the old position is checked once more, and a hit there locks it
            if (recheck_r && pos_r == recheck_pos_r) begin
              recheck_nxt = 1'b0;
              if (hit_lock) begin
                state_nxt  = SYNC_LOCK;
                revert     = 1'b1;
                marker_hit = 1'b1;
                lock_nxt   = recheck_moved_r;
              end else begin
                loss_nxt = !recheck_moved_r;
              end
            end
            if (pos_r == '0) begin
              if (hit_lock) begin
                state_nxt = SYNC_LOCK;
                lock_nxt = 1'b1;
                marker_hit = 1'b1;
                take_provisional_nxt = provisional_nxt;
              end else begin
                state_nxt   = SYNC_SEARCH;
                discard_nxt = discard_nxt || provisional_nxt;
                reacquire   = hit_acq;
              end
              provisional_nxt = 1'b0;
            end else if (hit_acq && !recheck_r) begin
              // a marker away from the check beat moves VERIFY, and the provisional codeword goes
              reacquire = 1'b1;
              discard_nxt = discard_nxt || provisional_nxt;
              provisional_nxt = 1'b0;
              cw_store_nxt = 1'b0;
              recheck_nxt = 1'b1;
              recheck_moved_nxt = 1'b1;
              recheck_pos_nxt = frame_beats - pos_r;
            end
          end
          SYNC_LOCK: begin
            if (pos_r == '0) begin
              kept_nxt = 1'b0;
              if (hit_lock) begin
                miss_nxt   = '0;
                marker_hit = 1'b1;
              end else if (kept_r) begin
                // the kept marker is verified, and this miss is not counted toward LOSS_COUNT
                state_nxt  = SYNC_VERIFY;
                enter_kept = 1'b1;
                loss_nxt   = 1'b1;
                miss_nxt   = '0;
              end else if (loss_limit == LOSS_W'(1)) begin
                state_nxt = SYNC_SEARCH;
                loss_nxt  = 1'b1;
                miss_nxt  = '0;
              end else begin
                state_nxt = SYNC_FLYWHEEL;
                miss_nxt  = LOSS_W'(1);
              end
            end else if (hit_acq && pos_r > cw_beats) begin
              // early marker between codewords, checked again at the expected position
              reacquire = 1'b1;
              recheck_nxt = 1'b1;
              recheck_moved_nxt = 1'b0;
              recheck_pos_nxt = frame_beats - pos_r;
            end else if (hit_acq) begin
              // a marker inside a codeword is kept with the position that the expected beat will
              // have behind it
              kept_nxt = 1'b1;
              kept_pos_nxt = frame_beats - pos_r;
              kept_first_nxt = marker_first;
            end
          end
          default: begin
            if (pos_r == '0) begin
              if (hit_lock) begin
                state_nxt  = SYNC_LOCK;
                miss_nxt   = '0;
                marker_hit = 1'b1;
              end else if (miss_r + 1'b1 >= loss_limit) begin
                state_nxt = SYNC_SEARCH;
                loss_nxt  = 1'b1;
                miss_nxt  = '0;
              end else begin
                miss_nxt = miss_r + 1'b1;
              end
            end else if (hit_acq) begin
              reacquire = 1'b1;
              loss_nxt  = 1'b1;
            end
          end
        endcase

        if (reacquire) begin
          // a marker ends here at a new position, and a codeword filling at the old one is lost
          lost_nxt = cw_active_nxt && cw_store_nxt;
          cw_active_nxt = 1'b0;
          cw_store_nxt = 1'b0;
          cw_drop_nxt = 1'b0;
          state_nxt = SYNC_VERIFY;
          pos_nxt = FRAME_W'(1);
          miss_nxt = '0;
        end else if (revert) begin
          // the expected marker is there after all, and the provisional codeword goes
          discard_nxt = discard_nxt || provisional_nxt;
          provisional_nxt = 1'b0;
          cw_active_nxt = 1'b0;
          cw_store_nxt = 1'b0;
          cw_drop_nxt = 1'b0;
          pos_nxt = FRAME_W'(1);
          miss_nxt = '0;
        end else if (enter_kept) begin
          // no codeword starts before VERIFY's check, because the kept position is past its start
          pos_nxt = (kept_pos_r == frame_beats - 1'b1) ? '0 : kept_pos_r + 1'b1;
        end else if (state_r != SYNC_SEARCH) begin
          pos_nxt = (pos_r == frame_beats - 1'b1) ? '0 : pos_r + 1'b1;

          // codeword start
          if (pos_r == FRAME_W'(1)) begin
            cw_active_nxt = 1'b1;
            if (!desc_ok) begin
              cw_store_nxt = 1'b0;
              cw_drop_nxt  = 1'b0;
            end else if (i_buf_free) begin
              cw_store_nxt = 1'b1;
              cw_drop_nxt = 1'b0;
              start_nxt = 1'b1;
              if (state_r == SYNC_VERIFY) provisional_nxt = 1'b1;
              else take_locked_nxt = 1'b1;
            end else begin
              cw_store_nxt = 1'b0;
              cw_drop_nxt = 1'b1;
              drop_codeword_nxt = 1'b1;
            end
          end

          // codeword beats
          if (cw_active_nxt && pos_r != '0 && pos_r <= cw_beats) begin
            fe_valid_nxt  = cw_store_nxt;
            fe_absent_nxt = (fe_cw_first_nxt ? '0 : fe_absent_r) | beat_absent;
            drop_beat_nxt = cw_drop_nxt;
            if (pos_r == cw_beats) begin
              cw_active_nxt = 1'b0;
              cw_store_nxt  = 1'b0;
              cw_drop_nxt   = 1'b0;
            end
          end
        end
      end
    end

    // a hit that sync acts on, never one of the encoder's stream
    marker_set = (reacquire || marker_hit || enter_kept) && !lb_sel_r;
    marker_valid_nxt = marker_valid_r;
    marker_beat_nxt = marker_beat_r;
    if (ap_restart) begin
      marker_valid_nxt = 1'b0;
      marker_beat_nxt  = '0;
    end else if (marker_set) begin
      marker_valid_nxt = 1'b1;
      marker_beat_nxt  = enter_kept ? kept_first_r : marker_first;
    end

    // restart from SEARCH
    if (restart) begin
      state_nxt = SYNC_SEARCH;
      corr_mode_nxt = mode_nxt;
      pos_nxt = '0;
      miss_nxt = '0;
      cw_active_nxt = 1'b0;
      cw_store_nxt = 1'b0;
      cw_drop_nxt = 1'b0;
      provisional_nxt = 1'b0;
      recheck_nxt = 1'b0;
      change_pending_nxt = 1'b0;

      // an arm that no beat has used yet is dropped as well, because this restart clears the chain
      // and a kept arm would override a later clear and count a beat taken before that change
      chain_armed_nxt = 1'b0;
    end

    // a kept marker lives only in LOCK
    if (state_nxt != SYNC_LOCK) kept_nxt = 1'b0;

    // an order change behind an accepted codeword restarts the chain with the beat after its last
    chain_next_pos = {1'b0, pos_nxt} + (FRAME_W + 1)'(valid1_r) + (FRAME_W + 1)'(valid0_r);
    if (!restart && mode_change && keep_filling && chain_next_pos == {1'b0, cw_beats} + 1'b1) begin
      change_pending_nxt = 1'b1;
      chain_armed_nxt = 1'b1;
      corr_mode_nxt = i_desc.mode;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SYNC_SEARCH;
      mode_r <= MODE_M16;
      corr_mode_r <= MODE_M16;
      pos_r <= '0;
      miss_r <= '0;
      cw_active_r <= 1'b0;
      cw_store_r <= 1'b0;
      cw_drop_r <= 1'b0;
      provisional_r <= 1'b0;
      take_provisional_r <= 1'b0;
      take_locked_r <= 1'b0;
      take_wait_r <= '0;
      recheck_r <= 1'b0;
      recheck_moved_r <= 1'b0;
      recheck_pos_r <= '0;
      kept_r <= 1'b0;
      kept_pos_r <= '0;
      kept_first_r <= '0;
      change_pending_r <= 1'b0;
      chain_armed_r <= 1'b0;
      fe_valid_r <= 1'b0;
      commit_r <= 1'b0;
      discard_r <= 1'b0;
      lost_r <= 1'b0;
      start_r <= 1'b0;
      drop_codeword_r <= 1'b0;
      drop_beat_r <= 1'b0;
      lock_r <= 1'b0;
      loss_r <= 1'b0;
      marker_valid_r <= 1'b0;
      marker_beat_r <= '0;
    end else begin
      state_r <= state_nxt;
      mode_r <= mode_nxt;
      corr_mode_r <= corr_mode_nxt;
      pos_r <= pos_nxt;
      miss_r <= miss_nxt;
      cw_active_r <= cw_active_nxt;
      cw_store_r <= cw_store_nxt;
      cw_drop_r <= cw_drop_nxt;
      provisional_r <= provisional_nxt;
      take_provisional_r <= take_provisional_nxt;
      take_locked_r <= take_locked_nxt;
      take_wait_r <= take_wait_nxt;
      recheck_r <= recheck_nxt;
      recheck_moved_r <= recheck_moved_nxt;
      recheck_pos_r <= recheck_pos_nxt;
      kept_r <= kept_nxt;
      kept_pos_r <= kept_pos_nxt;
      kept_first_r <= kept_first_nxt;
      change_pending_r <= change_pending_nxt;
      chain_armed_r <= chain_armed_nxt;
      fe_valid_r <= fe_valid_nxt;
      commit_r <= commit_nxt;
      discard_r <= discard_nxt;
      lost_r <= lost_nxt;
      start_r <= start_nxt;
      drop_codeword_r <= drop_codeword_nxt;
      drop_beat_r <= drop_beat_nxt;
      lock_r <= lock_nxt;
      loss_r <= loss_nxt;
      marker_valid_r <= marker_valid_nxt;
      marker_beat_r <= marker_beat_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fe_valid_nxt) begin
      fe_data_r <= beat_data;
      fe_erased_r <= beat_erased;
      fe_absent_r <= fe_absent_nxt;
      fe_beat_r <= fe_beat_nxt;
      fe_sym_last_r <= fe_sym_last_nxt;
      fe_cw_first_r <= fe_cw_first_nxt;
      fe_cw_last_r <= fe_cw_last_nxt;
    end

    // a provisional codeword shows the head job of its first beat until its commit
    if (commit_nxt || start_nxt) desc_r <= i_desc;
  end

  assign o_fe_valid = fe_valid_r;
  assign o_fe_data = fe_data_r;
  assign o_fe_erased = fe_erased_r;
  assign o_fe_absent = fe_absent_r;
  assign o_fe_beat = fe_beat_r;
  assign o_fe_sym_last = fe_sym_last_r;
  assign o_fe_cw_first = fe_cw_first_r;
  assign o_fe_cw_last = fe_cw_last_r;
  assign o_fe_commit = commit_r;
  assign o_fe_desc = desc_r;
  assign o_fe_discard = discard_r;
  assign o_fe_lost = lost_r;
  assign o_cw_start = start_r;
  assign o_desc_take = commit_nxt;
  assign o_sync_state = state_r;
  assign o_marker_beat = marker_beat_r;
  assign o_marker_valid = marker_valid_r;
  assign o_ev_drop_cw = drop_codeword_r;
  assign o_ev_drop_beat = drop_beat_r;
  assign o_ev_lock = lock_r;
  assign o_ev_loss = loss_r;

  if (!PARAMS_OK) begin : g_params
    $error("apz_ingest: build parameters out of range");
  end

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lb_sel_r && i_lb_tvalid && !o_lb_tready |=> i_lb_tvalid && $stable(
      i_lb_tdata
  ))
  else $error("apz_ingest: loopback beat changed while held");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold |-> lb_sel_r)
  else $error("apz_ingest: hold outside loopback");

  // the encoder's stream keeps its marker position, so only a hold that missed a codeword drops it
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lb_sel_r |-> !drop_codeword_nxt)
  else $error("apz_ingest: codeword dropped in loopback");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_nxt |-> i_buf_free)
  else $error("apz_ingest: codeword started without a free buffer");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(commit_nxt && discard_nxt))
  else $error("apz_ingest: commit and discard together");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(lost_nxt && fe_valid_nxt))
  else $error("apz_ingest: sync loss on a stored beat");

  // a locked take waits only right after lock is declared, never beside a provisional codeword
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(take_locked_r && provisional_r))
  else $error("apz_ingest: locked take pending beside a provisional codeword");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_desc_take |-> i_desc_valid)
  else $error("apz_ingest: descriptor taken while no job accepts");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_desc_take |=> !o_desc_take ##1 !o_desc_take)
  else $error("apz_ingest: descriptor takes closer than the job manager allows");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (cw_store_r || cw_drop_r) |-> cw_active_r && !(cw_store_r && cw_drop_r))
  else $error("apz_ingest: codeword flags inconsistent");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) cw_active_r |-> state_r != SYNC_SEARCH)
  else $error("apz_ingest: codeword in progress while searching");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) recheck_r |-> state_r == SYNC_VERIFY)
  else $error("apz_ingest: old marker position checked outside VERIFY");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) kept_r |-> state_r == SYNC_LOCK)
  else $error("apz_ingest: marker kept outside LOCK");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) chain_armed_r |-> change_pending_r)
  else $error("apz_ingest: correlator restart armed without an order change");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      change_pending_r == (corr_mode_r != mode_r))
  else $error("apz_ingest: correlator order differs from the sync order outside a change");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) ap_restart |=> !o_marker_valid)
  else $error("apz_ingest: marker beat kept over a restart");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) marker_set |-> beat_valid && !lb_sel_r)
  else $error("apz_ingest: marker beat set without a combined beat");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) pos_r < frame_beats)
  else $error("apz_ingest: frame position out of range");
`endif

endmodule
