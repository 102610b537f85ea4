module tb_frontend;

  import apz_pkg::*;
  import apz_model_pkg::*;

  localparam int unsigned MAX_CYCLES_DEFAULT = 60_000_000;
  localparam int unsigned HIST = 8;

  // ingest latency from an accepted input beat to its sync decision event
  localparam int unsigned EVENT_LAT = 4;

  typedef struct packed {
    logic [N_APERTURE_MAX-1:0][BEAT_W-1:0] data;
    logic [N_APERTURE_MAX-1:0][LANES-1:0]  erased;
    ap_mask_t                              absent;
  } beat_t;

  // one expected codeword, in acceptance order
  typedef struct {
    int frame;
    bit lost;
    bit check_data;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  int unsigned passed = 0;
  int unsigned failed = 0;
  longint unsigned cycle = 0;
  longint unsigned max_cycles = MAX_CYCLES_DEFAULT;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed <= 30) $display("FAIL [%0d] %s", cycle, what);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $display("FAIL watchdog after %0d cycles", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  // dut connections
  logic                        cb_valid;
  beat_num_t                   cb_beat_num;
  logic [N_APERTURE_MAX-1:0][BEAT_W-1:0] cb_data;
  logic [N_APERTURE_MAX-1:0][LANES-1:0] cb_erased;
  ap_mask_t                    cb_absent;
  logic                        ap_restart;
  logic                        lb_tvalid;
  logic                        lb_tready;
  logic        [   BEAT_W-1:0] lb_tdata;
  logic                        cfg_loopback;
  mode_thr_t                   cfg_acq_thr;
  mode_thr_t                   cfg_lock_thr;
  logic        [   LOSS_W-1:0] cfg_loss_count;
  logic                        desc_valid;
  desc_t                       desc;
  logic                        desc_take;
  logic                        buf_free;
  logic                        fe_valid;
  logic [N_APERTURE_MAX-1:0][BEAT_W-1:0] fe_data;
  logic [N_APERTURE_MAX-1:0][LANES-1:0] fe_erased;
  ap_mask_t                    fe_absent;
  logic        [          2:0] fe_beat;
  logic                        fe_sym_last;
  logic                        fe_cw_first;
  logic                        fe_cw_last;
  logic                        fe_commit;
  desc_t                       fe_desc;
  logic                        fe_discard;
  logic                        fe_lost;
  logic                        cw_start;
  sync_state_e                 sync_state;
  beat_num_t                   marker_beat;
  logic                        marker_valid;
  logic                        ev_drop_cw;
  logic                        ev_drop_beat;
  logic                        ev_lock;
  logic                        ev_loss;
  logic                        sym_valid;
  sym_t                        sym;
  logic                        sym_cw_last;
  logic        [OVF_CNT_W-1:0] sym_ovf_count;
  ap_mask_t                    sym_absent;
  logic                        ev_commit;
  desc_t                       ev_desc;
  logic                        ev_discard;
  logic                        ev_lost;
  logic                        rdy_valid;
  logic                        rdy_ready;
  chbuf_t                      rdy_buf;
  desc_t                       rdy_desc;
  logic        [OVF_CNT_W-1:0] rdy_ovf_count;
  logic                        rdy_sync_lost;
  logic                        rel_valid;
  chbuf_t                      rel_buf;
  logic                        rd_valid;
  chbuf_t                      rd_buf;
  row_t                        rd_row;
  sym_t        [ ROW_SYMS-1:0] rd_sym;
  logic                        inj_arm;
  logic                        inj_double;
  logic                        ecc_sec;
  logic                        ecc_ded;
  chbuf_t                      ecc_buf;

  apz_ingest u_ingest (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cb_valid      (cb_valid),
      .i_cb_beat_num   (cb_beat_num),
      .i_cb_data       (cb_data),
      .i_cb_erased     (cb_erased),
      .i_cb_absent     (cb_absent),
      .i_restart       (ap_restart),
      .i_lb_tvalid     (lb_tvalid),
      .o_lb_tready     (lb_tready),
      .i_lb_tdata      (lb_tdata),
      .i_cfg_loopback  (cfg_loopback),
      .i_cfg_acq_thr   (cfg_acq_thr),
      .i_cfg_lock_thr  (cfg_lock_thr),
      .i_cfg_loss_count(cfg_loss_count),
      .i_desc_valid    (desc_valid),
      .i_desc          (desc),
      .o_desc_take     (desc_take),
      .i_buf_free      (buf_free),
      .o_fe_valid      (fe_valid),
      .o_fe_data       (fe_data),
      .o_fe_erased     (fe_erased),
      .o_fe_absent     (fe_absent),
      .o_fe_beat       (fe_beat),
      .o_fe_sym_last   (fe_sym_last),
      .o_fe_cw_first   (fe_cw_first),
      .o_fe_cw_last    (fe_cw_last),
      .o_fe_commit     (fe_commit),
      .o_fe_desc       (fe_desc),
      .o_fe_discard    (fe_discard),
      .o_fe_lost       (fe_lost),
      .o_cw_start      (cw_start),
      .o_sync_state    (sync_state),
      .o_marker_beat   (marker_beat),
      .o_marker_valid  (marker_valid),
      .o_ev_drop_cw    (ev_drop_cw),
      .o_ev_drop_beat  (ev_drop_beat),
      .o_ev_lock       (ev_lock),
      .o_ev_loss       (ev_loss)
  );

  apz_pstat u_pstat (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_fe_valid     (fe_valid),
      .i_fe_data      (fe_data),
      .i_fe_erased    (fe_erased),
      .i_fe_absent    (fe_absent),
      .i_fe_beat      (fe_beat),
      .i_fe_sym_last  (fe_sym_last),
      .i_fe_cw_first  (fe_cw_first),
      .i_fe_cw_last   (fe_cw_last),
      .i_fe_commit    (fe_commit),
      .i_fe_desc      (fe_desc),
      .i_fe_discard   (fe_discard),
      .i_fe_lost      (fe_lost),
      .o_sym_valid    (sym_valid),
      .o_sym          (sym),
      .o_sym_cw_last  (sym_cw_last),
      .o_sym_ovf_count(sym_ovf_count),
      .o_sym_absent   (sym_absent),
      .o_ev_commit    (ev_commit),
      .o_ev_desc      (ev_desc),
      .o_ev_discard   (ev_discard),
      .o_ev_lost      (ev_lost)
  );

  apz_chstore u_chstore (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cw_start     (cw_start),
      .i_sym_valid    (sym_valid),
      .i_sym          (sym),
      .i_sym_cw_last  (sym_cw_last),
      .i_sym_ovf_count(sym_ovf_count),
      .i_ev_commit    (ev_commit),
      .i_ev_desc      (ev_desc),
      .i_ev_discard   (ev_discard),
      .i_ev_lost      (ev_lost),
      .i_cw_lost      (fe_lost),
      .i_cw_discard   (fe_discard),
      .o_buf_free     (buf_free),
      .o_rdy_valid    (rdy_valid),
      .i_rdy_ready    (rdy_ready),
      .o_rdy_buf      (rdy_buf),
      .o_rdy_desc     (rdy_desc),
      .o_rdy_ovf_count(rdy_ovf_count),
      .o_rdy_sync_lost(rdy_sync_lost),
      .i_rel_valid    (rel_valid),
      .i_rel_buf      (rel_buf),
      .i_rd_valid     (rd_valid),
      .i_rd_buf       (rd_buf),
      .i_rd_row       (rd_row),
      .o_rd_sym       (rd_sym),
      .i_inj_arm      (inj_arm),
      .i_inj_double   (inj_double),
      .o_ecc_sec      (ecc_sec),
      .o_ecc_ded      (ecc_ded),
      .o_ecc_buf      (ecc_buf)
  );

  // frames from the model
  int frame_handle[$];
  int frame_m_log2[$];
  beat_t frame_beats[$][$];
  sym_t frame_syms[$][$];
  int frame_ovf[$];
  scale_t [N_APERTURE_MAX-1:0] frame_scales[$];

  // scales and erasure metrics of the job, set in the model of every frame and in the descriptor
  scale_t job_scale[N_APERTURE_MAX] = '{default: scale_t'(12)};
  erase_t job_erase[N_APERTURE_MAX] = '{default: erase_t'(32)};

  function automatic sym_t model_sym(input int h, input int k);
    sym_t s;
    s = '0;
    for (int n = 0; n < NZ_MAX; n++) begin
      s.pairs[n].slot   = slot_t'(apz_m_cs_pair_slot(h, k, n));
      s.pairs[n].metric = pair_metric_t'(apz_m_cs_pair_metric(h, k, n));
    end
    for (int a = 0; a < N_APERTURE_MAX; a++) begin
      s.spans[a].valid = apz_m_cs_span_valid_ap(h, k, a) != 0;
      s.spans[a].first = slot_t'(apz_m_cs_span_first_ap(h, k, a));
      s.spans[a].last  = slot_t'(apz_m_cs_span_last_ap(h, k, a));
    end
    s.overflow = apz_m_cs_overflow(h, k) != 0;
    return s;
  endfunction

  // caches the received beats and the model's compressed symbols of a frame
  function automatic int add_frame(input int h, input int m_log2);
    int f;
    int nbeats;
    int nsyms;
    beat_t beats[$];
    sym_t syms[$];
    beat_t b;
    scale_t [N_APERTURE_MAX-1:0] scales;
    for (int a = 0; a < N_APERTURE_MAX; a++) begin
      apz_m_set_job_ap(h, a, job_scale[a], job_erase[a]);
      scales[a] = job_scale[a];
    end
    apz_m_compress(h);
    nbeats = apz_m_frame_beats(h);
    nsyms  = 15120 / m_log2;
    for (int beat = 0; beat < nbeats; beat++) begin
      b = '0;
      for (int a = 0; a < N_APERTURE_MAX; a++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          b.data[a][lane*COUNT_W+:COUNT_W] = count_t'(apz_m_rx_count_ap(h, a, beat, lane));
          b.erased[a][lane] = apz_m_rx_erased_ap(h, a, beat, lane) != 0;
        end
      end
      beats.push_back(b);
    end
    for (int k = 0; k < nsyms; k++) syms.push_back(model_sym(h, k));
    f = frame_handle.size();
    frame_handle.push_back(h);
    frame_m_log2.push_back(m_log2);
    frame_beats.push_back(beats);
    frame_syms.push_back(syms);
    frame_ovf.push_back(apz_m_cs_ovf_count(h));
    frame_scales.push_back(scales);
    return f;
  endfunction

  function automatic int new_handle(input int m_log2, input int seed);
    int h;
    h = apz_m_new(m_log2, 0, NZ_MAX, LLR_W, SM_W, N_OUTER, WIN_LEN);
    if (h < 0) $fatal(1, "model refused the build parameters");
    apz_m_data_random(h, seed);
    apz_m_encode(h);
    return h;
  endfunction

  function automatic int clean_frame(input int m_log2, input int seed, input int pulse);
    int h;
    h = new_handle(m_log2, seed);
    apz_m_channel_clean(h, pulse);
    return add_frame(h, m_log2);
  endfunction

  function automatic int noisy_frame(input int m_log2, input int seed, input int ks_milli,
                                     input int kb_milli, input int burst_ppm,
                                     input int burst_slots);
    int h;
    h = new_handle(m_log2, seed);
    apz_m_channel(h, seed, ks_milli, kb_milli, burst_ppm, burst_slots);
    return add_frame(h, m_log2);
  endfunction

  function automatic int marker_beats_of(input int m_log2);
    return MARKER_SYMS << (m_log2 - 4);
  endfunction

  function automatic int frame_period(input int f);
    return frame_beats[f].size();
  endfunction

  // slot stream source
  beat_t stream_q[$];
  int stream_pos = 0;
  int unsigned gap_pct = 0;
  bit src_lb = 1'b0;
  logic drv_valid = 1'b0;
  beat_t drv_beat = '0;
  beat_num_t beat_num_base = '0;
  int accept_hist[HIST];
  bit lb_held_seen = 1'b0;

  function automatic void append_frame(input int f, input int first_beat, input int last_beat);
    for (int b = first_beat; b <= last_beat; b++) stream_q.push_back(frame_beats[f][b]);
  endfunction

  function automatic void append_beats(input int count, input beat_t value);
    for (int b = 0; b < count; b++) stream_q.push_back(value);
  endfunction

  // marker metric of the stream at a candidate start, the slots fired in any aperture
  function automatic int stream_hits(input int start, input mode_e mode);
    int hits;
    int per;
    hits = 0;
    per  = 1 << int'(mode);
    for (int j = 0; j < MARKER_SYMS; j++) begin
      int slot;
      int beat;
      bit fired;
      slot  = int'(marker_slot(mode, j));
      beat  = start + j * per + slot / LANES;
      fired = 1'b0;
      if (beat < stream_q.size()) begin
        for (int a = 0; a < N_APERTURE_MAX; a++) begin
          if (!stream_q[beat].erased[a][slot%LANES] &&
              stream_q[beat].data[a][(slot%LANES)*COUNT_W+:COUNT_W] != 0)
            fired = 1'b1;
        end
      end
      if (fired) hits++;
    end
    return hits;
  endfunction

  // candidate starts from `first` on whose metric reaches the acquisition threshold
  function automatic void stream_acq_hits(input int first, input mode_e mode, ref int starts[$]);
    starts.delete();
    for (int t = first; t + (MARKER_SYMS << int'(mode)) <= stream_q.size(); t++) begin
      if (stream_hits(t, mode) >= int'(cfg_acq_thr[mode])) starts.push_back(t);
    end
  endfunction

  // Acquisition-level hits acted on while the first codeword waits for VERIFY, from the end of
  // the marker at `first` to the check one period later. Any of them would move VERIFY.
  function automatic int verify_hits(input int first, input int period, input mode_e mode);
    int count;
    count = 0;
    for (int t = first + 1; t < first + period && t + (MARKER_SYMS << int'(mode)) <= stream_q.size();
         t++) begin
      if (stream_hits(t, mode) >= int'(cfg_acq_thr[mode])) count++;
    end
    return count;
  endfunction

  // the test empties the stream through this flag, the driver acknowledges by clearing it
  bit stream_clear = 1'b0;

  task automatic restart_stream();
    stream_clear = 1'b1;
    while (stream_clear) @(posedge clk);
  endtask

  always @(posedge clk) begin
    logic ready_now;
    int   next_pos;
    // the combiner offers no beat while the datapath is in reset
    ready_now = src_lb ? lb_tready : rst_n;
    next_pos  = stream_pos;
    if (drv_valid && ready_now) next_pos = stream_pos + 1;
    accept_hist[cycle%HIST] <= (drv_valid && ready_now) ? stream_pos : -1;
    if (src_lb && drv_valid && !lb_tready) lb_held_seen <= 1'b1;
    if (stream_clear) begin
      stream_q.delete();
      stream_clear = 1'b0;
      stream_pos <= 0;
      drv_valid  <= 1'b0;
    end else if (drv_valid && !ready_now) begin
      stream_pos <= next_pos;
      drv_valid  <= 1'b1;
    end else if (next_pos < stream_q.size() && $urandom_range(99) >= gap_pct) begin
      stream_pos <= next_pos;
      drv_valid  <= 1'b1;
      drv_beat   <= stream_q[next_pos];
    end else begin
      stream_pos <= next_pos;
      drv_valid  <= 1'b0;
    end
  end

  // in loopback the combined stream carries unrelated beats that must be ignored
  always_comb begin
    cb_valid = src_lb ? 1'b1 : drv_valid;
    cb_beat_num = beat_num_base + beat_num_t'(stream_pos);
    cb_data = src_lb ? '1 : drv_beat.data;
    cb_erased = src_lb ? '0 : drv_beat.erased;
    cb_absent = src_lb ? '1 : drv_beat.absent;
    lb_tvalid = src_lb ? drv_valid : 1'b0;
    lb_tdata = drv_beat.data[0];
  end

  // job manager
  mode_e cur_mode = MODE_M16;
  seq_t  seq_r;

  always @(posedge clk) begin
    if (!rst_n) seq_r <= '0;
    else if (desc_take) seq_r <= seq_r + 1'b1;
  end

  always_comb begin
    desc = '0;
    desc.seq = seq_r;
    desc.job = job_t'(8'h5a);
    desc.mode = cur_mode;
    desc.rate = RATE_1_2;
    desc.iter_limit = iter_t'(8);
    desc.early_stop = 1'b1;
    for (int a = 0; a < N_APERTURE_MAX; a++) begin
      desc.scale[a] = job_scale[a];
      desc.erase[a] = job_erase[a];
    end
  end

  // events
  int unsigned n_drop_cw = 0;
  int unsigned n_drop_beat = 0;
  int unsigned n_lock = 0;
  int unsigned n_loss = 0;
  int lock_beat = -1;
  int first_lock_beat = -1;
  int loss_beat = -1;
  longint unsigned loss_cycle = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (ev_drop_cw) n_drop_cw <= n_drop_cw + 1;
      if (ev_drop_beat) n_drop_beat <= n_drop_beat + 1;
      if (ev_loss) begin
        n_loss <= n_loss + 1;
        loss_beat <= accept_hist[(cycle+HIST-EVENT_LAT)%HIST];
        loss_cycle <= cycle;
      end
      if (ev_lock) begin
        n_lock <= n_lock + 1;
        lock_beat <= accept_hist[(cycle+HIST-EVENT_LAT)%HIST];
        if (first_lock_beat < 0) first_lock_beat <= accept_hist[(cycle+HIST-EVENT_LAT)%HIST];
      end
    end
  end

  // absent apertures of every codeword the compressor ends or loses, in order
  ap_mask_t sym_absent_log[$];
  ap_mask_t lost_absent_log[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (sym_valid && sym_cw_last) sym_absent_log.push_back(sym_absent);
      if (ev_lost) lost_absent_log.push_back(sym_absent);
    end
  end

  // sync state changes, and the stream index of every descriptor take
  sync_state_e state_log[$];
  int commit_beat[$];
  int unsigned verify_takes = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (state_log.size() == 0 || state_log[$] != sync_state) state_log.push_back(sync_state);
      if (desc_take) begin
        commit_beat.push_back(accept_hist[(cycle+HIST-EVENT_LAT)%HIST]);
        if (sync_state == SYNC_VERIFY) verify_takes <= verify_takes + 1;
      end
    end
  end

  function automatic string state_text(input sync_state_e state);
    case (state)
      SYNC_SEARCH: return "S";
      SYNC_VERIFY: return "V";
      SYNC_LOCK:   return "L";
      default:     return "F";
    endcase
  endfunction

  // sync states entered since the log was cleared, one letter each
  function automatic string state_trace();
    string text;
    text = "";
    foreach (state_log[i]) text = {text, state_text(state_log[i])};
    return text;
  endfunction

  // iteration controller side
  typedef enum int {
    CTL_IDLE,
    CTL_TAKE,
    CTL_READ,
    CTL_DRAIN,
    CTL_REL
  } ctl_state_e;

  expect_t exp_q[$];
  ctl_state_e ctl_state = CTL_IDLE;
  bit ctl_stall = 1'b0;

  // with ctl_keep the controller holds the buffers of the codewords it read, as two decodes do,
  // and gives them back one a cycle once it is cleared
  bit ctl_keep = 1'b0;
  chbuf_t kept_q[$];
  int unsigned n_accepted = 0;
  int unsigned n_sec = 0;
  int unsigned n_ded = 0;
  int cur_frame = -1;
  bit cur_check = 1'b0;
  chbuf_t cur_buf;
  int cur_rows = 0;
  int rows_left = 0;
  int drain = 0;
  int unsigned take_delay = 0;
  int unsigned rows_checked = 0;

  // read pipeline mirror, CHS_RD_LAT stages
  logic rdp_valid[CHS_RD_LAT];
  int rdp_frame[CHS_RD_LAT];
  int rdp_row[CHS_RD_LAT];
  bit rdp_check[CHS_RD_LAT];
  chbuf_t rdp_buf[CHS_RD_LAT];

  // symbols that the ecc test corrupted on purpose are not compared
  bit skip_ded_symbol = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctl_state <= CTL_IDLE;
      rdy_ready <= 1'b0;
      rd_valid  <= 1'b0;
      rel_valid <= 1'b0;
      for (int s = 0; s < CHS_RD_LAT; s++) rdp_valid[s] <= 1'b0;
    end else begin
      rel_valid <= 1'b0;
      rd_valid <= 1'b0;

      // read data check
      rdp_valid[0] <= rd_valid;
      rdp_frame[0] <= cur_frame;
      rdp_row[0] <= int'(rd_row);
      rdp_check[0] <= cur_check;
      rdp_buf[0] <= rd_buf;
      for (int s = 1; s < CHS_RD_LAT; s++) begin
        rdp_valid[s] <= rdp_valid[s-1];
        rdp_frame[s] <= rdp_frame[s-1];
        rdp_row[s]   <= rdp_row[s-1];
        rdp_check[s] <= rdp_check[s-1];
        rdp_buf[s]   <= rdp_buf[s-1];
      end
      if (rdp_valid[CHS_RD_LAT-1]) begin
        if (ecc_sec) n_sec <= n_sec + 1;
        if (ecc_ded) begin
          n_ded <= n_ded + 1;
          check(ecc_buf == rdp_buf[CHS_RD_LAT-1], "double-bit error reported on the wrong buffer");
        end
        if (ecc_sec) begin
          check(ecc_buf == rdp_buf[CHS_RD_LAT-1], "single-bit error reported on the wrong buffer");
        end
        if (rdp_check[CHS_RD_LAT-1] && !(ecc_ded && skip_ded_symbol)) begin
          rows_checked <= rows_checked + 1;
          for (int q = 0; q < ROW_SYMS; q++) begin
            sym_t want;
            want = frame_syms[rdp_frame[CHS_RD_LAT-1]][4*rdp_row[CHS_RD_LAT-1]+q];
            if (rd_sym[q] === want) passed++;
            else begin
              check(1'b0, $sformatf(
                    "frame %0d symbol %0d: read %h, model %h",
                    rdp_frame[CHS_RD_LAT-1],
                    4 * rdp_row[CHS_RD_LAT-1] + q,
                    rd_sym[q],
                    want
                    ));
            end
          end
        end
      end else begin
        if (ecc_sec || ecc_ded) check(1'b0, "ecc event without a read");
      end

      case (ctl_state)
        CTL_IDLE: begin
          if (!ctl_keep && kept_q.size() != 0) begin
            rel_valid <= 1'b1;
            rel_buf   <= kept_q.pop_front();
          end else if (rdy_valid && !ctl_stall) begin
            take_delay <= $urandom_range(3);
            ctl_state  <= CTL_TAKE;
          end
        end
        CTL_TAKE: begin
          if (take_delay != 0) take_delay <= take_delay - 1;
          else if (!rdy_ready) rdy_ready <= 1'b1;
          else begin
            expect_t e;
            rdy_ready <= 1'b0;
            check(rdy_valid, "ready offer withdrawn");
            check(rdy_desc.seq == seq_t'(n_accepted), $sformatf(
                  "codeword %0d carries sequence number %0d", n_accepted, rdy_desc.seq));
            n_accepted <= n_accepted + 1;
            cur_buf <= rdy_buf;
            if (exp_q.size() == 0) begin
              check(1'b0, $sformatf(
                    "unexpected codeword %0d (sync lost %0b)", n_accepted, rdy_sync_lost));
              e.frame = -1;
              e.lost = rdy_sync_lost;
              e.check_data = 1'b0;
            end else begin
              e = exp_q.pop_front();
              check(
                  rdy_sync_lost == e.lost, $sformatf(
                  "codeword %0d sync-lost flag %0b, expected %0b", n_accepted, rdy_sync_lost, e.lost
                  ));
              if (e.frame >= 0) begin
                check(int'(rdy_desc.mode) == frame_m_log2[e.frame] - 4, $sformatf(
                      "codeword %0d descriptor of order %0d", n_accepted, rdy_desc.mode));
              end
              if (e.check_data && !e.lost) begin
                check(int'(rdy_ovf_count) == frame_ovf[e.frame], $sformatf(
                      "codeword %0d overflow count %0d, model %0d",
                      n_accepted,
                      rdy_ovf_count,
                      frame_ovf[e.frame]
                      ));
                check(rdy_desc.scale == frame_scales[e.frame], $sformatf(
                      "codeword %0d descriptor scales %h, model %h",
                      n_accepted,
                      rdy_desc.scale,
                      frame_scales[e.frame]
                      ));
              end
            end
            cur_frame <= e.frame;
            cur_check <= e.check_data && !e.lost;
            cur_rows  <= int'(mode_symbols(rdy_desc.mode)) / ROW_SYMS;
            rows_left <= int'(mode_symbols(rdy_desc.mode)) / ROW_SYMS;
            // a codeword that lost sync holds no buffer, so nothing is released for it
            if (rdy_sync_lost) ctl_state <= CTL_IDLE;
            else ctl_state <= e.check_data ? CTL_READ : CTL_REL;
          end
        end
        CTL_READ: begin
          // rows are read from the last one down, which catches a codeword offered before its end
          if ($urandom_range(99) < 85) begin
            rd_valid <= 1'b1;
            rd_buf   <= cur_buf;
            rd_row   <= row_t'(rows_left - 1);
            if (rows_left == 1) begin
              ctl_state <= CTL_DRAIN;
              drain <= CHS_RD_LAT + 1;
            end
            rows_left <= rows_left - 1;
          end
        end
        CTL_DRAIN: begin
          if (drain == 0) ctl_state <= CTL_REL;
          else drain <= drain - 1;
        end
        default: begin
          if (ctl_keep) begin
            kept_q.push_back(cur_buf);
          end else begin
            rel_valid <= 1'b1;
            rel_buf   <= cur_buf;
          end
          ctl_state <= CTL_IDLE;
        end
      endcase
    end
  end

  // scenario helpers
  task automatic reset_dut(input mode_e mode);
    rst_n <= 1'b0;
    cur_mode <= mode;
    @(posedge clk);
    restart_stream();
    repeat (3) @(posedge clk);
    exp_q.delete();
    n_accepted <= 0;
    n_drop_cw <= 0;
    n_drop_beat <= 0;
    n_lock <= 0;
    n_loss <= 0;
    lock_beat <= -1;
    first_lock_beat <= -1;
    loss_beat <= -1;
    n_sec <= 0;
    n_ded <= 0;
    rows_checked <= 0;
    ctl_stall <= 1'b0;
    ctl_keep = 1'b0;
    kept_q.delete();
    verify_takes <= 0;
    @(posedge clk);
    state_log.delete();
    commit_beat.delete();
    sym_absent_log.delete();
    lost_absent_log.delete();
    beat_num_base = beat_num_t'($urandom);
    rst_n <= 1'b1;
  endtask

  function automatic void expect_frame(input int f);
    expect_t e;
    e.frame = f;
    e.lost = 1'b0;
    e.check_data = 1'b1;
    exp_q.push_back(e);
  endfunction

  function automatic void expect_unchecked();
    expect_t e;
    e.frame = -1;
    e.lost = 1'b0;
    e.check_data = 1'b0;
    exp_q.push_back(e);
  endfunction

  function automatic void expect_lost();
    expect_t e;
    e.frame = -1;
    e.lost = 1'b1;
    e.check_data = 1'b0;
    exp_q.push_back(e);
  endfunction

  // runs the stream out and waits until every expected codeword has been read and released
  task automatic finish_stream(input string name);
    int waited;
    int limit;
    waited = 0;
    limit  = 2 * stream_q.size() + 20000;
    while ((stream_pos < stream_q.size() || exp_q.size() != 0 || ctl_state != CTL_IDLE) &&
           waited < limit) begin
      @(posedge clk);
      waited++;
    end
    repeat (64) @(posedge clk);
    check(stream_pos == stream_q.size(), $sformatf("%s: stream not consumed", name));
    check(exp_q.size() == 0, $sformatf(
          "%s: %0d expected codewords never offered", name, exp_q.size()));
    check(!rdy_valid, $sformatf("%s: extra codeword offered", name));
  endtask

  task automatic wait_state(input sync_state_e state, input int limit, output bit seen);
    seen = 1'b0;
    for (int c = 0; c < limit && !seen; c++) begin
      @(posedge clk);
      if (sync_state == state) seen = 1'b1;
    end
  endtask

  // tests
  `include "tb_frontend_tests.svh"
  `include "tb_frontend_edges.svh"
  `include "tb_frontend_aperture.svh"
  `include "tb_frontend_early.svh"

  initial begin
    string test;
    int seed;
    if (!$value$plusargs("test=%s", test)) test = "pstat";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg_loopback = 1'b0;
    set_thresholds();
    cfg_loss_count = LOSS_W'(3);
    desc_valid = 1'b1;
    inj_arm = 1'b0;
    inj_double = 1'b0;
    rdy_ready = 1'b0;
    rd_valid = 1'b0;
    rel_valid = 1'b0;
    rd_buf = '0;
    rd_row = '0;
    rel_buf = '0;

    case (test)
      "pstat": test_pstat(seed);
      "sync":  test_sync(seed);
      "acq":   test_acquisition(seed);
      "drop":  test_drop(seed);
      "ecc":   test_ecc(seed);
      "slip":  test_slip(seed);
      "order": test_order(seed);
      "order-gap": test_order_gap(seed);
      "input": test_input_switch(seed);
      "thr":   test_thresholds(seed);
      "provisional": test_provisional_fill(seed);
      "aperture": test_aperture(seed);
      "restart": test_restart(seed);
      "verify-move": test_verify_move(seed);
      "discard-room": test_discard_room(seed);
      "early-slip": test_early_slip(seed);
      default: check(1'b0, {"unknown test ", test});
    endcase

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1, "frontend %s failed", test);
    $finish;
  end

endmodule
