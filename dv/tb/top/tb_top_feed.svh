  // slot input items: one frame period of a model frame from a start beat, or of silence
  typedef struct {
    int h;
    int start;
  } feed_item_t;

  feed_item_t      feed_q[$];
  bit              feed_on = 1'b0;
  int              feed_beat = -1;
  int unsigned     feed_depth = 3;
  int unsigned     feed_items_done = 0;
  longint unsigned feed_pushed = 0;
  longint unsigned feed_item_start[$];

  // keeps a few beats queued in the source, so that a stop takes effect within a few beats
  always @(posedge clk) begin
    if (feed_on) begin
      while (u_slot_source.pending() < feed_depth && feed_q.size() != 0) begin
        logic [63:0] data;
        logic [15:0] erased;
        if (feed_beat < 0) begin
          feed_beat = feed_q[0].start;
          feed_item_start.push_back(feed_pushed);
        end
        data = '0;
        erased = '0;
        if (feed_q[0].h >= 0) begin
          for (int lane = 0; lane < LANES; lane++) begin
            data = set_lane(data, lane, apz_m_rx_count(feed_q[0].h, feed_beat, lane));
            erased[lane] = 1'(apz_m_rx_erased(feed_q[0].h, feed_beat, lane));
          end
        end
        u_slot_source.push(data, erased);
        feed_pushed++;
        feed_beat++;
        if (feed_beat == FRAME_BEATS) begin
          void'(feed_q.pop_front());
          feed_beat = -1;
          feed_items_done++;
        end
      end
    end
  end

  function automatic void feed_frame(input int h, input int start = 0);
    feed_item_t item;
    item.h = h;
    item.start = start;
    feed_q.push_back(item);
  endfunction

  function automatic void feed_silence();
    feed_frame(-1);
  endfunction

  // stops the input after the beats already queued, which the ingest takes while out of reset
  task automatic feed_stop();
    feed_on = 1'b0;
    feed_q.delete();
    feed_beat = -1;
    while (u_slot_source.pending() != 0 || slot_tvalid) @(posedge clk);
  endtask

  task automatic feed_wait_empty(input longint unsigned timeout);
    longint unsigned start;
    start = cycle;
    while ((feed_q.size() != 0 || u_slot_source.pending() != 0) && cycle - start < timeout)
      @(posedge clk);
    check(feed_q.size() == 0 && u_slot_source.pending() == 0, "slot input not taken in time");
  endtask

  // an M = 16, rate 1/2 frame from the model, clean (ks_milli 0) or through the Poisson channel
  function automatic top_frame new_frame(input int frame_seed, input int ks_milli,
                                         input int kb_milli);
    int       h;
    top_frame frame;
    h = apz_m_new(M_LOG2, 0, NZ_MAX, LLR_W, SM_W, N_OUTER, WIN_LEN);
    apz_m_data_random(h, frame_seed);
    apz_m_encode(h);
    if (ks_milli == 0) apz_m_channel_clean(h, PULSE);
    else apz_m_channel(h, frame_seed * 7 + 3, ks_milli, kb_milli, 0, 0);
    frame = new(h);
    return frame;
  endfunction

  // marker beats as sent, without noise or erasure
  function automatic void clean_marker(input int h);
    for (int beat = 0; beat < MARKER_BEATS; beat++) begin
      for (int lane = 0; lane < LANES; lane++)
        apz_m_set_rx(h, beat, lane, apz_m_tx_count(h, beat, lane, PULSE), 0);
    end
  endfunction

  function automatic void erase_beats(input int h, input int first, input int last);
    for (int beat = first; beat <= last; beat++) begin
      for (int lane = 0; lane < LANES; lane++)
        apz_m_set_rx(h, beat, lane, apz_m_rx_count(h, beat, lane), 1);
    end
  endfunction
