// soft resets requested while the responses of a record's data bursts are still owed
task automatic run_soft_status();
  cfg_entries = 16'd8;
  hard_reset(1'b1);
  for (int round = 0; round < 24; round++) begin
    aw_pct = 100;
    w_pct  = 100;
    b_min  = 20;
    b_max  = 40 + int'($urandom_range(40));
    sw_pct = 100;
    traffic(3 + int'($urandom_range(4)), 100);
    wait_cycles(20 + int'($urandom_range(400)));
    soft_reset(round % 2 == 1);
  end
  b_min = 0;
  b_max = 10;
  traffic(6, 60);
  wait_all_reported(200000);
  check(lost_seen > 0, "lost-to-reset records written");
  check(record_events == next_seq, $sformatf("one record event per record, %0d events for %0d records",
                                            record_events, next_seq));
  check(int'(oldest) == next_seq, "oldest unreported after the last record");
endtask

// soft resets requested from three cycles before to two after the last data response of a record
// returns, so that the status write of the record meets the drain
task automatic run_soft_resp();
  int delay;
  cfg_entries = 16'd8;
  hard_reset(1'b1);
  delay  = 60;
  aw_pct = 100;
  w_pct  = 100;
  b_min  = delay;
  b_max  = delay;
  sw_pct = 100;
  for (int round = 0; round < 12; round++) begin
    int  quiet;
    bit  seen;
    traffic(1, 100);

    // the last data burst: a W last with no address behind it
    quiet = 0;
    seen  = 1'b0;
    while (!seen || quiet < delay + 2 - round % 6) begin
      @(posedge clk);
      if (wvalid && wready && wlast) begin
        seen  = 1'b1;
        quiet = 0;
      end else if (awvalid) begin
        quiet = 0;
      end else if (seen) begin
        quiet++;
      end
    end
    soft_reset(round % 2 == 1);
    wait_cycles(2 * delay);
  end
  b_min = 0;
  b_max = 10;
  traffic(6, 60);
  wait_all_reported(200000);
  check(lost_seen > 0, "lost-to-reset records written");
  check(record_events == next_seq, $sformatf("one record event per record, %0d events for %0d records",
                                            record_events, next_seq));
  check(int'(oldest) == next_seq, "oldest unreported after the last record");
endtask
