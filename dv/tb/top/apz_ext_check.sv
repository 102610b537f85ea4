module apz_ext_check
  import apz_pkg::*;
  import apz_tb_pkg::*;
  import apz_model_pkg::*;
#(
    parameter int unsigned N_APERTURE = N_APERTURE_MAX
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                                  i_fe_valid,
    input logic  [N_APERTURE_MAX-1:0][BEAT_W-1:0] i_fe_data,
    input logic  [N_APERTURE_MAX-1:0][ LANES-1:0] i_fe_erased,
    input logic                                  i_fe_cw_first,
    input logic                                  i_fe_cw_last,
    input logic                                  i_fe_commit,
    input desc_t                                 i_fe_desc,
    input logic                                  i_fe_discard,
    input logic                                  i_fe_lost,

    input logic     i_in_start,
    input slot_id_t i_in_slot,
    input chbuf_t   i_in_buf,
    input desc_t    i_in_desc,
    input logic     i_in_first,
    input logic     i_in_cancel,
    input logic     i_in_done,

    input logic     i_out_start,
    input slot_id_t i_out_slot,
    input desc_t    i_out_desc,
    input logic     i_out_first,
    input logic     i_out_cancel,
    input logic     i_out_done,

    input logic                              i_in_wr_valid,
    input slot_id_t                          i_in_wr_slot,
    input mode_e                             i_in_wr_mode,
    input sym_idx_t [MAX_SEGS-1:0]           i_in_wr_sym,
    input logic     [IL_LANES-1:0]           i_in_wr_mask,
    input llr_t     [IL_LANES-1:0]           i_in_wr_llr,
    input logic                              i_ol_wr_valid,
    input slot_id_t                          i_ol_wr_slot,
    input pos_t     [ N_OUTER-1:0][1:0]      i_ol_wr_pos,
    input logic     [ N_OUTER-1:0][1:0]      i_ol_wr_mask,
    input llr_t     [ N_OUTER-1:0][1:0]      i_ol_wr_llr,

    input logic     i_il_inj_arm,
    input logic     i_il_inj_double,
    input logic     i_il_ecc_ded,
    input slot_id_t i_il_ecc_slot,
    input logic     i_ch_ecc_ded,
    input chbuf_t   i_ch_ecc_buf
);

  localparam int MESSAGES_PER_PASS = 4;
  localparam int LIVE_CAPTURES = 6;
  localparam int LIVE_DECODERS = 6;
  localparam int MODEL_PASSES = 32;

  // codewords forwarded by the ingest, oldest first
  typedef struct {
    int    id;
    bit    committed;
    bit    ended;
    desc_t desc;
  } capture_t;

  // codewords bound by the iteration controller
  typedef struct {
    int    h;
    desc_t desc;
    int    inner_passes;
    int    outer_passes;
    int    excluded_pass;
    string excluded_why;
  } codeword_t;

  // the pass each SISO runs, and its expected and written positions
  localparam int INNER = 0;
  localparam int OUTER = 1;

  bit        active   [2];
  int        run_seq  [2];
  int        run_pass [2];
  bit        known    [2];
  bit        cancelled[2];
  int        run_errors[2];
  int        run_slot [2];
  byte       expected [2][MODEL_CODED_BITS];
  byte       written  [2][MODEL_CODED_BITS];

  capture_t  captures[$];
  codeword_t codewords[int];
  int        decoder_order[$];
  int        slot_seq[2];
  int        buf_seq[4];
  bit        rst_seen = 1'b0;
  bit        started = 1'b0;
  bit        il_armed = 1'b0;
  bit        il_armed_double = 1'b0;
  string     held[2][$];
  int        held_more[2];

  // apertures that must reach the ingest idle (data 0, every lane erased): those the build lacks
  // always, and those that AP_CTRL leaves disabled as far as the test says
  ap_mask_t  idle_apertures = 4'b1110;
  longint    idle_beats = 0;
  int        idle_errors = 0;

  longint    compared = 0;
  longint    skipped = 0;
  int        passes_checked[2] = '{0, 0};
  int        passes_cut = 0;
  int        passes_left_out[string];
  int        passes_unknown = 0;
  string     run_reason[2];
  int        codewords_bound = 0;
  int        codewords_excluded = 0;
  int        errors = 0;

  function automatic void error(input string what);
    errors++;
    fail($sformatf("extrinsics: %s", what));
  endfunction

  function automatic string side_name(input int side);
    return (side == INNER) ? "inner" : "outer";
  endfunction

  function automatic string pass_name(input int side);
    return $sformatf("codeword seq %0d pass %0d", run_seq[side], run_pass[side]);
  endfunction

  // ingest output

  function automatic void drop_capture(input int index);
    apz_m_capture_free(captures[index].id);
    captures.delete(index);
  endfunction

  function automatic int newest_open();
    if (captures.size() == 0 || captures[$].ended) return -1;
    return captures.size() - 1;
  endfunction

  function automatic int oldest_uncommitted();
    foreach (captures[i]) if (!captures[i].committed) return i;
    return -1;
  endfunction

  function automatic void idle_check();
    for (int a = 1; a < N_APERTURE_MAX; a++) begin
      if (!idle_apertures[a] && a < N_APERTURE) continue;
      if (i_fe_data[a] != '0 || i_fe_erased[a] != '1) begin
        if (idle_errors < 4)
          error($sformatf("aperture %0d not idle at the ingest: data 0x%016h erased 0x%04h", a,
                          i_fe_data[a], i_fe_erased[a]));
        idle_errors++;
      end
    end
    idle_beats++;
  endfunction

  function automatic void ingest_cycle();
    int index;
    if (i_fe_valid) idle_check();
    if (i_fe_valid) begin
      if (i_fe_cw_first) begin
        capture_t capture;
        index = newest_open();
        if (index >= 0) captures[index].ended = 1'b1;
        while (captures.size() >= LIVE_CAPTURES) drop_capture(0);
        capture.id = apz_m_capture_new();
        capture.committed = 1'b0;
        capture.ended = 1'b0;
        captures.push_back(capture);
      end
      index = newest_open();
      if (index < 0) begin
        error("ingest beat outside a codeword");
      end else begin
        for (int a = 0; a < N_APERTURE_MAX; a++)
          apz_m_capture_beat_ap(captures[index].id, a, longint'(i_fe_data[a]),
                                int'(i_fe_erased[a]));
        if (i_fe_cw_last) captures[index].ended = 1'b1;
      end
    end

    // lost ends the filling codeword, which is then reported without a decode
    if (i_fe_lost) begin
      index = newest_open();
      if (index >= 0) captures[index].ended = 1'b1;
    end
    if (i_fe_commit) begin
      index = oldest_uncommitted();
      if (index < 0) begin
        error($sformatf("commit of seq %0d without a codeword", i_fe_desc.seq));
      end else begin
        captures[index].committed = 1'b1;
        captures[index].desc = i_fe_desc;
      end
    end
    if (i_fe_discard) begin
      index = oldest_uncommitted();
      if (index < 0) error("discard without a codeword");
      else drop_capture(index);
    end
  endfunction

  // model decoder of a codeword at its first inner pass, from the beats the ingest forwarded

  function automatic int build_decoder(input desc_t desc);
    int    h;
    desc_t bound;
    foreach (captures[i]) begin
      if (captures[i].committed && captures[i].desc.seq == desc.seq) begin
        // the channel store adds the absent apertures to the descriptor the ingest committed
        bound = desc;
        bound.absent = '0;
        if (captures[i].desc != bound) error($sformatf(
              "seq %0d bound with a descriptor other than the one committed", desc.seq));
        h = apz_m_capture_decoder_ap(captures[i].id, int'(desc.mode) + 4, int'(desc.rate),
                                     NZ_MAX, LLR_W, SM_W, N_OUTER, WIN_LEN,
                                     int'(desc.scale[0]), int'(desc.erase[0]),
                                     int'(desc.scale[1]), int'(desc.erase[1]),
                                     int'(desc.scale[2]), int'(desc.erase[2]),
                                     int'(desc.scale[3]), int'(desc.erase[3]));
        if (h < 0)
          error($sformatf("seq %0d: %0d beats forwarded, not a whole codeword at M = %0d",
                          desc.seq, apz_m_capture_beats(captures[i].id), 16 << int'(desc.mode)));
        drop_capture(i);
        return h;
      end
    end
    error($sformatf("seq %0d bound without a committed codeword from the ingest", desc.seq));
    return -1;
  endfunction

  function automatic void bind_codeword(input desc_t desc);
    codeword_t word;
    int seq;
    seq = int'(desc.seq);
    if (codewords.exists(seq)) error($sformatf("seq %0d bound twice", seq));
    while (decoder_order.size() >= LIVE_DECODERS) begin
      int old;
      old = decoder_order.pop_front();
      if (codewords[old].h >= 0) apz_m_free(codewords[old].h);
      codewords.delete(old);
    end
    word.h = build_decoder(desc);
    word.desc = desc;
    word.inner_passes = 0;
    word.outer_passes = 0;
    word.excluded_pass = 0;
    word.excluded_why = "";
    codewords[seq] = word;
    decoder_order.push_back(seq);
    codewords_bound++;
  endfunction

  // pass starts and ends

  function automatic void start_pass(input int side, input desc_t desc, input int slot);
    int seq;
    seq = int'(desc.seq);
    if (active[side]) error($sformatf("%s start while %s runs", side_name(side), pass_name(side)));
    active[side] = 1'b1;
    run_seq[side] = seq;
    run_slot[side] = slot;
    cancelled[side] = 1'b0;
    run_errors[side] = 0;
    held[side].delete();
    held_more[side] = 0;
    known[side] = 1'b0;
    run_reason[side] = "";
    run_pass[side] = 0;
    if (!codewords.exists(seq)) begin
      error($sformatf("%s pass of seq %0d, which was never bound", side_name(side), seq));
      return;
    end
    if (side == INNER) begin
      codewords[seq].inner_passes++;
      run_pass[side] = 2 * codewords[seq].inner_passes - 1;
    end else begin
      codewords[seq].outer_passes++;
      run_pass[side] = 2 * codewords[seq].outer_passes;
    end
    if (codewords[seq].excluded_pass != 0) begin
      run_reason[side] = codewords[seq].excluded_why;
      return;
    end
    if (codewords[seq].h < 0) return;
    if (run_pass[side] > MODEL_PASSES) begin
      error($sformatf("%s runs past %0d passes", pass_name(side), MODEL_PASSES));
      return;
    end
    apz_m_ext_pass(codewords[seq].h, run_pass[side], expected[side]);
    written[side] = '{default: 8'd0};
    known[side] = 1'b1;
  endfunction

  function automatic void finish_pass(input int side);
    int missing;
    if (!active[side]) begin
      error($sformatf("%s done without a pass", side_name(side)));
      return;
    end
    report_held(side);
    if (known[side]) begin
      missing = 0;
      for (int y = 0; y < MODEL_CODED_BITS; y++) begin
        if (written[side][y] > 1 || (written[side][y] == 0 && !cancelled[side])) missing++;
      end
      if (missing != 0)
        error($sformatf("%s: %0d positions not written exactly once", pass_name(side), missing));
    end
    count_pass(side, 1'b1);
    active[side] = 1'b0;
  endfunction

  // a pass cut by a datapath reset counts as cut short but not as checked, as its done never comes
  function automatic void count_pass(input int side, input bit done);
    if (known[side]) begin
      if (done) passes_checked[side]++;
      if (cancelled[side] || !done) passes_cut++;
    end else if (run_reason[side] != "") begin
      passes_left_out[run_reason[side]]++;
    end else begin
      passes_unknown++;
    end
  endfunction

  // a double flip leaves its codeword out, as every later write can derive from the flipped value;
  // forgive drops the mismatches held in its running passes as well
  function automatic void exclude(input int seq, input string why, input bit forgive);
    for (int side = INNER; side <= OUTER; side++) begin
      if (forgive && active[side] && run_seq[side] == seq && held[side].size() != 0) begin
        $display("extrinsics: %0d mismatches of %s before the flag left out", held[side].size() +
                 held_more[side], pass_name(side));
        skipped += longint'(held[side].size() + held_more[side]);
        held[side].delete();
        held_more[side] = 0;
      end
    end
    if (!codewords.exists(seq) || codewords[seq].excluded_pass != 0) return;
    codewords[seq].excluded_pass = codewords[seq].inner_passes + codewords[seq].outer_passes;
    codewords[seq].excluded_why = why;
    codewords_excluded++;
    $display("extrinsics: seq %0d left out from pass %0d on: %s", seq,
             codewords[seq].excluded_pass, why);
    for (int side = INNER; side <= OUTER; side++) begin
      if (active[side] && run_seq[side] == seq) begin
        known[side]      = 1'b0;
        run_reason[side] = why;
      end
    end
  endfunction

  // the first inner pass does not use the extrinsic memory's contents, so its errors are ignored
  function automatic bit first_pass(input int seq);
    return codewords.exists(seq) && codewords[seq].inner_passes == 1 &&
        codewords[seq].outer_passes == 0;
  endfunction

  // writes

  function automatic bit write_known(input int side, input int lanes);
    if (!active[side]) begin
      error($sformatf("%s write outside a pass", side_name(side)));
      return 1'b0;
    end
    if (known[side]) return 1'b1;
    if (codewords.exists(run_seq[side]) && codewords[run_seq[side]].excluded_pass != 0) begin
      skipped += longint'(lanes);
    end else begin
      run_errors[side]++;
      if (run_errors[side] <= MESSAGES_PER_PASS)
        error($sformatf("%s write of %s, whose expected values are unknown", side_name(side),
                        pass_name(side)));
    end
    return 1'b0;
  endfunction

  // lane, or engine and bit, name the write in a message
  function automatic void compare(input int side, input int y, input int got, input int lane,
                                  input int bit_no);
    int want;
    if (y >= int'(N_CODED)) begin
      error($sformatf("%s: write past the codeword, y %0d", pass_name(side), y));
      return;
    end
    want = int'(expected[side][y]);
    written[side][y]++;
    compared++;
    if (got != want) begin
      if (held[side].size() < MESSAGES_PER_PASS)
        held[side].push_back($sformatf(
              "%s: extrinsic y %0d (%s) expected %0d got %0d",
              pass_name(side),
              y,
              (side == INNER) ? $sformatf("lane %0d", lane) :
                  $sformatf("engine %0d bit c%0d", lane, bit_no),
              want,
              got
              ));
      else held_more[side]++;
    end
  endfunction

  // mismatches wait for the end of their pass, so that a channel-store flag later in the pass
  // can still leave them out
  function automatic void report_held(input int side);
    foreach (held[side][i]) error(held[side][i]);
    errors += held_more[side];
    held[side].delete();
    held_more[side] = 0;
  endfunction

  // bit lanes of an inner write at log2 M of m: 64 / M symbols up to M = 64, one at M = 128
  function automatic int inner_lanes_used(input int m);
    return (m <= 6 ? 64 >> m : 1) * m;
  endfunction

  function automatic void inner_write();
    int m;
    int used;
    if (!write_known(INNER, $countones(i_in_wr_mask))) return;
    m = int'(codewords[run_seq[INNER]].desc.mode) + 4;
    if (int'(i_in_wr_slot) != run_slot[INNER] || i_in_wr_mode != codewords[run_seq[INNER]].desc.mode)
      error($sformatf("%s: inner write to slot %0d mode %0d", pass_name(INNER), i_in_wr_slot,
                      i_in_wr_mode));
    used = inner_lanes_used(m);
    for (int n = 0; n < int'(IL_LANES); n++) begin
      if (!i_in_wr_mask[n]) continue;
      if (n >= used) error($sformatf("%s: inner write on unused lane %0d", pass_name(INNER), n));
      else compare(INNER, m * int'(i_in_wr_sym[n/m]) + n % m, int'(i_in_wr_llr[n]), n, 0);
    end
  endfunction

  function automatic void outer_write();
    if (!write_known(OUTER, $countones(i_ol_wr_mask))) return;
    if (int'(i_ol_wr_slot) != run_slot[OUTER])
      error($sformatf("%s: outer write to slot %0d", pass_name(OUTER), i_ol_wr_slot));
    for (int e = 0; e < int'(N_OUTER); e++) begin
      for (int b = 0; b < 2; b++) begin
        if (i_ol_wr_mask[e][b])
          compare(OUTER, int'(i_ol_wr_pos[e][b]), int'(i_ol_wr_llr[e][b]), e, b);
      end
    end
  endfunction

  // double-bit errors

  // The flipped write is found from the arm, as the memory flips one entry of the first write that
  // follows it. The codeword is then left out from that write on, whenever the error is flagged.
  // The side that takes the flip when both write in one cycle is not specified, so both are left out.
  function automatic void injection_cycle();
    bit inner;
    bit outer;
    int m;
    m = int'(i_in_wr_mode) + 4;
    inner = 1'b0;
    for (int n = 0; n < int'(IL_LANES) && n < inner_lanes_used(m); n++)
      inner |= i_in_wr_valid && i_in_wr_mask[n];
    outer = i_ol_wr_valid && (|i_ol_wr_mask);
    if (il_armed && (inner || outer)) begin
      if (il_armed_double && inner && active[INNER])
        exclude(run_seq[INNER], "double flip written into the extrinsic memory", 1'b0);
      if (il_armed_double && outer && active[OUTER])
        exclude(run_seq[OUTER], "double flip written into the extrinsic memory", 1'b0);
      il_armed = 1'b0;
    end
    if (i_il_inj_arm) begin
      il_armed = 1'b1;
      il_armed_double = i_il_inj_double;
    end
  endfunction

  // A flag outside the first inner pass (which does not use the memory's contents) must come
  // from a flipped write seen above, or the comparison could have run on corrupted values.
  function automatic void extrinsic_error_cycle();
    int seq;
    if (!i_il_ecc_ded || slot_seq[i_il_ecc_slot] < 0) return;
    seq = slot_seq[i_il_ecc_slot];
    if (first_pass(seq) || !codewords.exists(seq) || codewords[seq].excluded_pass != 0) return;
    error($sformatf("extrinsic-memory double-bit error of seq %0d, which no armed flip hit", seq));
  endfunction

  // The flipped row of the channel store cannot be placed from these ports, so the codeword is
  // left out from the flag, together with the mismatches its running pass has held until then.
  // A flag later than the end of the pass that read the row leaves them reported.
  function automatic void store_error_cycle();
    if (i_ch_ecc_ded && buf_seq[i_ch_ecc_buf] >= 0)
      exclude(buf_seq[i_ch_ecc_buf], "double-bit error read from the channel store", 1'b1);
  endfunction

  function automatic void clear();
    while (captures.size() != 0) drop_capture(0);
    foreach (codewords[seq]) if (codewords[seq].h >= 0) apz_m_free(codewords[seq].h);
    codewords.delete();
    decoder_order.delete();
    slot_seq = '{default: -1};
    buf_seq = '{default: -1};
    for (int side = INNER; side <= OUTER; side++) begin
      report_held(side);
      if (active[side]) count_pass(side, 1'b0);
      active[side] = 1'b0;
    end
  endfunction

  // writes first, then ends, then starts, as a pass's writes retire no later than its done
  always @(posedge i_clk) begin
    // flops start from random values, so nothing counts before the first reset
    if (!i_rst_n) begin
      if (!rst_seen) clear();
      rst_seen = 1'b1;
      started  = 1'b1;
      il_armed = 1'b0;
    end else if (started) begin
      rst_seen = 1'b0;
      ingest_cycle();
      injection_cycle();
      if (i_in_wr_valid) inner_write();
      if (i_ol_wr_valid) outer_write();
      if (i_in_cancel && active[INNER]) cancelled[INNER] = 1'b1;
      if (i_out_cancel && active[OUTER]) cancelled[OUTER] = 1'b1;
      extrinsic_error_cycle();
      store_error_cycle();
      if (i_in_done) finish_pass(INNER);
      if (i_out_done) finish_pass(OUTER);
      if (i_in_start) begin
        if (i_in_first) begin
          bind_codeword(i_in_desc);
          slot_seq[i_in_slot] = int'(i_in_desc.seq);
          buf_seq[i_in_buf] = int'(i_in_desc.seq);
        end
        start_pass(INNER, i_in_desc, int'(i_in_slot));
      end
      if (i_out_start) begin
        if (i_out_first && !codewords.exists(int'(i_out_desc.seq)))
          error($sformatf("outer first pass of seq %0d before its inner pass", i_out_desc.seq));
        start_pass(OUTER, i_out_desc, int'(i_out_slot));
      end
    end
  end

  // counts of the run; none compared while the model decoded codewords fails the test
  function automatic void report();
    int left_out;
    left_out = 0;
    foreach (passes_left_out[why]) left_out += passes_left_out[why];
    for (int side = INNER; side <= OUTER; side++) begin
      report_held(side);
      if (active[side])
        $display("extrinsics: %s still runs at the end, %s", pass_name(side),
                 known[side] ? "its writes so far compared" : "left out");
    end
    if (passes_unknown != 0)
      error($sformatf("%0d passes of codewords whose expected values are unknown", passes_unknown));
    $display("extrinsics: %0d ingest beats with apertures 0x%0h idle, %0d not idle", idle_beats,
             idle_apertures | ap_mask_t'(~((1 << N_APERTURE) - 1)), idle_errors);
    $display(
        "extrinsics: %0d compared in %0d inner and %0d outer passes (%0d cut short) of %0d codewords, %0d passes and %0d writes of %0d codewords left out, %0d mismatches",
        compared, passes_checked[INNER], passes_checked[OUTER], passes_cut, codewords_bound,
        left_out, skipped, codewords_excluded, errors);
    foreach (passes_left_out[why])
      $display("extrinsics: %s: %0d passes left out", why, passes_left_out[why]);
    if (compared == 0 && apz_m_decodes() != 0)
      fail($sformatf("extrinsics: none compared while the model decoded %0d codewords",
                     apz_m_decodes()));
  endfunction

endmodule
