// a job that ends in the cycle of a push leaves the queue with the pushed job alone
task automatic check_new_head(input logic [7:0] id, input int mode, input int limit,
                              input seq_t seq_model, input logic valid_after_write,
                              input string what);
  int gap;
  check(valid_after_write === 1'b0, {what, ": no descriptor in the cycle after the write"});
  gap = 0;
  while (!(desc_valid && desc.job == id) && gap < 10) begin
    step();
    gap++;
  end
  check(desc_valid === 1'b1, {what, ": pushed job offered"});
  check(desc.job == id && int'(desc.mode) == mode && int'(desc.iter_limit) == limit,
        {what, ": descriptor of the pushed job"});
  check_eq(32'(desc.seq), 32'(seq_model), {what, ": sequence number carried on"});
  check_job_status(1, int'(id), {what, ": pushed job alone at the head"});
endtask

task automatic test_queue_ends(inout seq_t seq_model);
  logic valid_after_write;

  wr(A_CTRL, 32'h1);
  wr(A_IRQ_STATUS, 32'hFFFF_FFFF);
  mon_clear();

  // count end of the only job in the access cycle of a push
  push_job(0, 0, 1, 8, 8'h31, 8'h10, 12'h28, 1);
  wr(A_JOB_CFG, job_cfg_word(2, 1, 1, 6, 8'h32));
  wr(A_JOB_COUNT, 32'h0);
  while (!desc_valid) step();
  fork
    wr(A_JOB_CMD, 32'h1);
    begin
      step();
      check(desc_valid === 1'b1, "old job offered in the access cycle");
      desc_take = 1'b1;
      step();
      desc_take = 1'b0;
      seq_model++;
    end
  join
  valid_after_write = desc_valid;
  check_last(8'h31, 0, "count end in the push cycle");
  rd_check(A_IRQ_STATUS, 32'(1) << I_JOB_END, "JOB_END and no JOB_REJECT");
  check(mon_job_end_pulses == 1, "one job end for the count end");
  check_new_head(8'h32, 2, 6, seq_model, valid_after_write, "count end in the push cycle");
  take(seq_model);
  wr(A_IRQ_STATUS, 32'hFFFF_FFFF);

  // flush and push in one write with one job held
  mon_clear();
  wr(A_JOB_CFG, job_cfg_word(1, 0, 0, 3, 8'h33));
  wr(A_JOB_COUNT, 32'h0);
  wr(A_JOB_CMD, 32'h3);
  valid_after_write = desc_valid;
  check_last(8'h32, 1, "flush with a push");
  rd_check(A_IRQ_STATUS, 32'(1) << I_JOB_END, "JOB_END and no JOB_REJECT on flush and push");
  check_new_head(8'h33, 1, 3, seq_model, valid_after_write, "flush with a push");
  take(seq_model);

  // abort of the head id and push in one write
  wr(A_IRQ_STATUS, 32'hFFFF_FFFF);
  mon_clear();
  wr(A_JOB_CFG, job_cfg_word(3, 1, 1, 16, 8'h34));
  wr(A_JOB_COUNT, 32'h2);
  wr(A_JOB_CMD, 32'h0000_3305);
  valid_after_write = desc_valid;
  check_new_head(8'h34, 3, 16, seq_model, valid_after_write, "abort with a push");
  check(mon_abort_pulses == 1 && mon_abort_job == 8'h33, "abort pulse with the head id");
  check_last(8'h33, 2, "abort with a push");
  take(seq_model);
  take(seq_model);
  check(desc_valid === 1'b0, "pushed job ends by its own count");
  check_last(8'h34, 0, "pushed job ended by count");
  check_job_status(0, 0, "queue empty at the end");
  rd_check(A_NEXT_SEQ, 32'(seq_model), "NEXT_SEQ at the end of the queue tests");
  wr(A_CTRL, 32'h0);
  wr(A_IRQ_STATUS, 32'hFFFF_FFFF);
endtask
