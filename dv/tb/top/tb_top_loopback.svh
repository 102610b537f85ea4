  // lock from clean input: STATUS.SYNC, IRQ_STATUS.LOCK and o_irq, with only LOCK enabled
  task automatic expect_lock(input longint unsigned timeout, input string what);
    reg_wait(REG_STATUS, 32'h3, SYNC_LOCK, timeout, $sformatf("%s: STATUS.SYNC LOCK", what));
    reg_check(REG_IRQ_STATUS, 32'(1 << IRQ_LOCK), 32'(1 << IRQ_LOCK), $sformatf(
              "%s: IRQ_STATUS.LOCK", what));
    check(irq, $sformatf("%s: o_irq low with IRQ_STATUS.LOCK enabled", what));
  endtask

  // waits until the encoder has taken every user beat queued and sent every expected tx frame
  task automatic encoder_wait_idle(input longint unsigned timeout, input string what);
    longint unsigned start;
    start = cycle;
    while ((u_data_source.pending() != 0 || tx_expected.size() != 0) && cycle - start < timeout)
      @(posedge clk);
    check(u_data_source.pending() == 0, $sformatf("%s: user beats not taken in time", what));
    check(tx_expected.size() == 0, $sformatf("%s: encoded frames missing on o_tx", what));
  endtask

  // registers after reset, user frames through the encoder and the loopback with noise on the
  // slot input, then frames on the encoded output without loopback
  task automatic test_loopback();
    localparam int unsigned FRAMES = 3;
    localparam int unsigned TX_FRAMES = 2;
    top_frame    frames[$];
    top_frame    tx_frames[$];
    top_record   list  [$];
    job_t        job;
    logic [31:0] data;
    logic        slverr;
    int unsigned good;
    int unsigned user_beats;
    u_watchdog.set_limit(400_000);

    // identification in the first access after reset, then the build
    reg_check(REG_ID, 32'hFFFF_FFFF, ID_VALUE, "ID");
    check(slot_tready, "slot input not ready after reset");
    reg_check(REG_PARAMS, 32'hFFFF_FFFF, PARAMS_VALUE, "PARAMS");
    reg_check(REG_CTRL, 32'hFFFF_FFFF, 0, "CTRL after reset");
    reg_check(REG_STATUS, 32'hFFFF_FFFF, 0, "STATUS after reset");
    reg_check(REG_SYNC_CFG, 32'hFFFF_FFFF, SYNC_CFG_RESET, "SYNC_CFG after reset");
    reg_check(REG_SYNC_ACQ, 32'hFFFF_FFFF, SYNC_ACQ_RESET, "SYNC_ACQ after reset");
    reg_check(REG_SYNC_LOCK, 32'hFFFF_FFFF, SYNC_LOCK_RESET, "SYNC_LOCK after reset");

    // write and read back, reserved bits ignored, byte strobes honoured
    reg_check(REG_JOB_LLR, 32'hFFFF_FFFF, JOB_LLR_RESET, "JOB_LLR after reset");
    reg_write(REG_JOB_LLR, 32'hF123_FF45);
    reg_check(REG_JOB_LLR, 32'hFFFF_FFFF, 32'h0123_0045, "JOB_LLR read back");
    u_apb.write(REG_JOB_COUNT, 32'hAABB_CCDD, 4'b0101, slverr);
    check(!slverr, "strobed write answered PSLVERR");
    reg_check(REG_JOB_COUNT, 32'hFFFF_FFFF, 32'h00BB_00DD, "JOB_COUNT after a strobed write");

    // error responses
    u_apb.read(REG_UNMAPPED, data, slverr);
    check(slverr && data == 0, "unmapped read: PSLVERR and data 0");
    u_apb.write(REG_ID, 32'h1234_5678, 4'hF, slverr);
    check(slverr, "write to ID: no PSLVERR");
    reg_check(REG_ID, 32'hFFFF_FFFF, ID_VALUE, "ID after a write");

    // loopback job, with noise on the slot input that the ingest must ignore
    job = make_job(8'h5A, 8, 1, 16, 40, FRAMES);
    for (int i = 0; i < FRAMES; i++) begin
      frames.push_back(new_frame(seed * 1000 + i, 0, 0));
      frames[i].decode(job);
    end
    axi_random(90, 0, 10);
    u_tx_sink.ready_percent = 70;
    u_data_source.gap_percent = 20;
    u_slot_source.gap_percent = 50;
    setup_ring(16);
    set_sync(MODE_M16);
    reg_write(REG_IRQ_ENABLE, 32'(1 << IRQ_LOCK));
    set_encoder(MODE_M16, RATE_12);
    set_ctrl(1'b1, 1'b1);
    feed_noise(4 * frame_beats(MODE_M16));
    feed_on = 1'b1;
    push_job(job);
    reg_check(REG_JOB_STATUS, 32'hFFFF_FFFF, {16'h0, job.id, 8'h01}, "JOB_STATUS after the push");
    check(!irq, "interrupt before any event");
    foreach (frames[i]) send_user_frame(frames[i]);

    expect_lock(4 * frame_beats(MODE_M16), "loopback");
    reg_check(REG_CNT_LOCK, 32'hFFFF_FFFF, 1, "CNT_LOCK");
    wait_records(FRAMES, 300_000, "loopback");
    feed_stop();
    wait_cycles(50);
    check_sequence(0, 0, FRAMES, list);
    good = 0;
    foreach (list[i]) begin
      check_decoded(list[i], frames[i], job, i, $sformatf("loopback seq %0d", i));
      check(list[i].flag(F_GOOD), $sformatf("loopback seq %0d: clean codeword not good", i));
      if (list[i].flag(F_GOOD)) good++;
    end

    // counters, job and interrupts after the job
    user_beats = FRAMES * ((frame_bytes(RATE_12) + 7) / 8);
    reg_check(REG_CNT_RECORDS, 32'hFFFF_FFFF, FRAMES, "CNT_RECORDS");
    reg_check(REG_CNT_GOOD, 32'hFFFF_FFFF, good, "CNT_GOOD");
    reg_check(REG_CNT_FAILED, 32'hFFFF_FFFF, FRAMES - good, "CNT_FAILED");
    reg_check(REG_CNT_ENC_FRAMES, 32'hFFFF_FFFF, FRAMES, "CNT_ENC_FRAMES");
    reg_check(REG_CNT_ENC_LEN_ERR, 32'hFFFF_FFFF, 0, "CNT_ENC_LEN_ERR");
    reg_check(REG_CNT_DROP_CW, 32'hFFFF_FFFF, 0, "CNT_DROP_CW");
    reg_check(REG_CNT_DROP_BEAT, 32'hFFFF_FFFF, 0, "CNT_DROP_BEAT");
    reg_check(REG_NEXT_SEQ, 32'hFFFF_FFFF, FRAMES, "NEXT_SEQ");
    reg_check(REG_OLDEST_SEQ, 32'hFFFF_FFFF, FRAMES, "OLDEST_SEQ");
    reg_check(REG_JOB_STATUS, 32'hFFFF_FFFF, {5'b0, 1'b1, 2'd0, job.id, 16'h0},
              "JOB_STATUS after the count");
    reg_check(REG_IRQ_STATUS, 32'hFFFF_FFFF, 32'((1 << IRQ_RECORD) | (1 << IRQ_JOB_END) |
                                                 (1 << IRQ_LOCK)), "IRQ_STATUS after the job");
    reg_write(REG_IRQ_STATUS, 32'h1FFF);
    reg_check(REG_IRQ_STATUS, 32'hFFFF_FFFF, 0, "IRQ_STATUS after W1C");
    @(posedge clk);
    check(!irq, "o_irq still high after the status was cleared");
    check_eq(tx_beats_seen, 0, "tx beats offered in loopback");
    check_eq(u_data_source.beats_sent, user_beats, "user beats taken");

    // without loopback the encoded frames leave on o_tx, held by i_tx_tready
    set_ctrl(1'b1, 1'b0);
    for (int i = 0; i < TX_FRAMES; i++) begin
      tx_frames.push_back(new_frame(seed * 1000 + FRAMES + i, 0, 0));
      send_user_frame(tx_frames[i]);
    end
    encoder_wait_idle(4 * TX_FRAMES * frame_beats(MODE_M16), "tx");
    check_eq(tx_frames_checked, TX_FRAMES, "tx frames checked against the model");
    check_eq(u_tx_sink.cycles_waiting != 0, 1, "tx: i_tx_tready never held the encoder");
    reg_check(REG_CNT_ENC_FRAMES, 32'hFFFF_FFFF, FRAMES + TX_FRAMES, "CNT_ENC_FRAMES after tx");
    reg_check(REG_CNT_RECORDS, 32'hFFFF_FFFF, FRAMES, "CNT_RECORDS after tx");
    free_frames(frames);
    free_frames(tx_frames);
  endtask
