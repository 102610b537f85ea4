// aperture registers, counters, restart pulse and job settings of every aperture

localparam logic [3:0] AP_PRESENT = 4'((1 << N_APERTURE) - 1);
localparam logic [31:0] JOB_LLR_RESET = 32'h0028_0010;
localparam logic [31:0] JOB_LLR_MASK = 32'h0FFF_00FF;
localparam logic [31:0] AP_DELAY_MASK = 32'h0000_01FF;

// restart pulses and the cycle of the last one
int mon_restart_pulses;
int mon_restart_cycle;
logic mon_restart_wide;

always @(posedge clk) begin
  if (!rst_n) begin
    mon_restart_wide <= 1'b0;
  end else if (ap_restart) begin
    mon_restart_pulses <= mon_restart_pulses + 1;
    if (mon_restart_cycle == cycle - 1) mon_restart_wide <= 1'b1;
    mon_restart_cycle <= cycle;
  end
end

function automatic logic [11:0] ap_addr(input logic [11:0] base, input int a);
  return base + 12'(4 * a);
endfunction

function automatic logic [31:0] job_llr_reset(input int a);
  return AP_PRESENT[a] ? JOB_LLR_RESET : 32'h0;
endfunction

task automatic check_ap_reset_values(input string tag);
  rd_check(A_AP_CTRL, 32'h1, {tag, " AP_CTRL"});
  rd_check(A_AP_STATUS, 32'h0, {tag, " AP_STATUS"});
  rd_check(A_MARKER_BEAT, 32'h0, {tag, " MARKER_BEAT"});
  for (int a = 0; a < 4; a++) begin
    rd_check(ap_addr(A_AP_DELAY0, a), 32'h0, $sformatf("%s AP_DELAY%0d", tag, a));
    rd_check(ap_addr(A_AP_ABSENT_CNT0, a), 32'h0, $sformatf("%s AP_ABSENT_CNT%0d", tag, a));
    rd_check(ap_addr(A_AP_LATE_CNT0, a), 32'h0, $sformatf("%s AP_LATE_CNT%0d", tag, a));
    if (a > 0) begin
      rd_check(ap_addr(A_JOB_LLR_AP0, a), job_llr_reset(a), $sformatf(
               "%s JOB_LLR_AP%0d", tag, a));
    end
  end
  check(ap_enable === 4'b0001, {tag, " enable output"});
  check(ap_delay === '0, {tag, " delay outputs"});
  check(ap_restart === 1'b0, {tag, " no restart pulse"});
endtask

// AP_CTRL, AP_DELAYa and JOB_LLR_APa with random strobes, fields of missing apertures stay 0
task automatic test_ap_registers();
  localparam int unsigned NUM_AP_RW = 8;
  logic [11:0] addr[NUM_AP_RW];
  logic [31:0] mask[NUM_AP_RW];
  logic [31:0] shadow[NUM_AP_RW];
  logic [31:0] data;
  logic [31:0] value;
  logic [3:0] strb;
  int r;
  logic [31:0] job_llr;

  rd(A_JOB_LLR, job_llr);

  addr[0] = A_AP_CTRL;
  mask[0] = 32'(AP_PRESENT);
  shadow[0] = 32'h1;
  for (int a = 0; a < 4; a++) begin
    addr[1+a] = ap_addr(A_AP_DELAY0, a);
    mask[1+a] = AP_PRESENT[a] ? AP_DELAY_MASK : 32'h0;
    shadow[1+a] = 32'h0;
  end
  for (int a = 1; a < 4; a++) begin
    addr[4+a] = ap_addr(A_JOB_LLR_AP0, a);
    mask[4+a] = AP_PRESENT[a] ? JOB_LLR_MASK : 32'h0;
    shadow[4+a] = job_llr_reset(a);
  end

  for (int n = 0; n < 400; n++) begin
    r = $urandom_range(NUM_AP_RW - 1);
    value = $urandom;
    strb = (n < 60) ? 4'hF : 4'($urandom);
    if ($urandom_range(3) == 0) begin
      rd(addr[r] | 12'($urandom_range(3)), data);
      check_eq(data, shadow[r], $sformatf("aperture read back 0x%03h", addr[r]));
    end else begin
      wr_strb(addr[r] | 12'($urandom_range(3)), value, strb);
      for (int b = 0; b < 4; b++) begin
        if (strb[b]) shadow[r][8*b+:8] = value[8*b+:8] & mask[r][8*b+:8];
      end
    end
  end
  for (int i = 0; i < NUM_AP_RW; i++) begin
    rd(addr[i], data);
    check_eq(data, shadow[i], $sformatf("aperture final read back 0x%03h", addr[i]));
  end

  // settings outputs follow the fields
  check(ap_enable === shadow[0][3:0], "enable output follows AP_CTRL");
  for (int a = 0; a < 4; a++) begin
    check(ap_delay[a] === shadow[1+a][8:0], $sformatf("delay output %0d follows AP_DELAY", a));
  end

  // every field written with ones, missing apertures read 0 without an error
  wr(A_AP_CTRL, 32'hFFFF_FFFF);
  rd_check(A_AP_CTRL, 32'(AP_PRESENT), "AP_CTRL of the apertures present");
  for (int a = 0; a < 4; a++) begin
    wr(ap_addr(A_AP_DELAY0, a), 32'hFFFF_FFFF);
    rd_check(ap_addr(A_AP_DELAY0, a), AP_PRESENT[a] ? 32'h1FF : 32'h0, $sformatf(
             "AP_DELAY%0d all ones", a));
    if (a > 0) begin
      wr(ap_addr(A_JOB_LLR_AP0, a), 32'hFFFF_FFFF);
      rd_check(ap_addr(A_JOB_LLR_AP0, a), AP_PRESENT[a] ? JOB_LLR_MASK : 32'h0, $sformatf(
               "JOB_LLR_AP%0d all ones", a));
    end
  end
  rd_check(A_JOB_LLR, job_llr, "JOB_LLR apart from JOB_LLR_APa");

  // back to the reset values
  wr(A_AP_CTRL, 32'h1);
  for (int a = 0; a < 4; a++) begin
    wr(ap_addr(A_AP_DELAY0, a), 32'h0);
    if (a > 0) wr(ap_addr(A_JOB_LLR_AP0, a), JOB_LLR_RESET);
  end
  check_ap_reset_values("after the aperture register test");
endtask

// one pulse in the cycle after the access phase of every AP_CTRL write, and for nothing else
task automatic test_ap_restart();
  int pulses;
  logic [31:0] data;
  logic err;

  mon_restart_pulses = 0;
  mon_restart_cycle = -10;
  for (int n = 0; n < 40; n++) begin
    logic [3:0] strb;
    logic [31:0] value;
    strb = 4'($urandom);
    value = $urandom;
    pulses = mon_restart_pulses;
    wr_strb(A_AP_CTRL | 12'($urandom_range(3)), value, strb);
    check(ap_restart === 1'b1, $sformatf("restart pulse after an AP_CTRL write, strobes %h", strb));
    if (strb[0]) begin
      check(ap_enable === (value[3:0] & AP_PRESENT), "enable taken with the restart");
    end
    step();
    check(ap_restart === 1'b0, "restart pulse lasts one cycle");
    check(mon_restart_pulses == pulses + 1, "one restart pulse a write");
    check(mon_restart_cycle == access_cycle + 1, $sformatf(
          "restart in the cycle after the access phase (%0d, %0d)", mon_restart_cycle,
          access_cycle));
  end

  // back to back writes give a pulse each
  pulses = mon_restart_pulses;
  wr(A_AP_CTRL, 32'h1);
  wr(A_AP_CTRL, 32'h1);
  step();
  check(mon_restart_pulses == pulses + 2, "back to back AP_CTRL writes restart twice");
  check(!mon_restart_wide, "restart pulses never last two cycles");

  // reads, other registers and refused accesses give none
  pulses = mon_restart_pulses;
  rd(A_AP_CTRL, data);
  wr(A_AP_DELAY0, 32'h5);
  wr(A_AP_STATUS, 32'hF, 1'b1);
  wr(A_MARKER_BEAT, 32'hF, 1'b1);
  wr(A_AP_ABSENT_CNT0, 32'h0);
  wr(A_CTRL, 32'h0);
  apb(1'b1, 12'h08C, 32'hF, 4'hF, data, err);
  check(err === 1'b1, "unmapped word beside AP_CTRL");
  step(2);
  check(mon_restart_pulses == pulses, "no restart from other accesses");
  rd_check(A_AP_DELAY0, 32'h5, "delay written without a restart");
  check(ap_delay[0] === 9'h5, "delay output changes with the register");
  wr(A_AP_DELAY0, 32'h0);

  // a write during a soft reset takes effect at once and still pulses
  wr(A_CTRL, 32'h4);
  check(job_status.soft_busy === 1'b1, "soft reset running");
  pulses = mon_restart_pulses;
  wr(A_AP_CTRL, 32'hF);
  check(ap_restart === 1'b1, "restart pulse from a write during the soft reset");
  check(ap_enable === AP_PRESENT, "enable taken during the soft reset");
  while (job_status.soft_busy === 1'b1) step();
  check(mon_restart_pulses == pulses + 1, "one restart pulse through the soft reset");
  rd_check(A_AP_CTRL, 32'(AP_PRESENT), "AP_CTRL kept through the soft reset");
  wr(A_IRQ_STATUS, 32'hFFFF_FFFF);

  // the hard reset restores AP_CTRL without a pulse from the register block
  wr(A_AP_CTRL, 32'h0);
  step();
  pulses = mon_restart_pulses;
  hard_reset();
  check(mon_restart_pulses == pulses, "no restart pulse from the hard reset");
  check(ap_enable === 4'b0001, "AP_CTRL resets to aperture 0 alone");

  // a write whose access phase is the first cycle after the hard reset
  wr(A_AP_CTRL, 32'h3);
  check(ap_restart === 1'b1, "restart pulse from a write in the first cycle after the reset");
  step();
  check(mon_restart_cycle == access_cycle + 1, "restart in the cycle after that access");
  check(mon_restart_pulses == pulses + 1, "that write alone pulses");
  check(ap_enable === (4'h3 & AP_PRESENT), "enable written in the first cycle after the reset");
  wr(A_AP_CTRL, 32'h1);
  step();
  check_reset_values("after the restart test");
endtask

// AP_STATUS and MARKER_BEAT show their inputs in the setup cycle of the read
task automatic test_ap_status();
  for (int n = 0; n < 20; n++) begin
    ap_mask_t absent;
    beat_num_t beat;
    logic valid;
    absent = ap_mask_t'($urandom);
    beat = beat_num_t'($urandom);
    valid = 1'($urandom);
    ap_absent_now = absent;
    marker_beat = beat;
    marker_valid = valid;
    step();
    rd_check(A_AP_STATUS, 32'(absent & AP_PRESENT), "AP_STATUS.ABSENT");
    rd_check(A_MARKER_BEAT, {15'h0, valid, beat}, "MARKER_BEAT");
  end

  // the value of the setup cycle is read
  fork
    rd_check(A_MARKER_BEAT, 32'h0001_1234, "MARKER_BEAT sampled in the setup phase");
    begin
      marker_beat  = 16'h1234;
      marker_valid = 1'b1;
      step();
      marker_beat  = 16'h5678;
      marker_valid = 1'b0;
    end
  join
  ap_absent_now = '0;
  marker_beat = '0;
  marker_valid = 1'b0;
  step();
  rd_check(A_AP_STATUS, 32'h0, "AP_STATUS back to 0");
  rd_check(A_MARKER_BEAT, 32'h0, "MARKER_BEAT back to 0");
endtask

task automatic read_ap_counters(input logic [31:0] absent[4], input logic [31:0] late[4],
                                input string tag);
  for (int a = 0; a < 4; a++) begin
    rd_check(ap_addr(A_AP_ABSENT_CNT0, a), absent[a], $sformatf("%s AP_ABSENT_CNT%0d", tag, a));
    rd_check(ap_addr(A_AP_LATE_CNT0, a), late[a], $sformatf("%s AP_LATE_CNT%0d", tag, a));
  end
endtask

// absent and late counters: counting, clear, clear against an event, saturation
task automatic test_ap_counters();
  logic [31:0] absent[4];
  logic [31:0] late[4];

  for (int a = 0; a < 4; a++) begin
    wr(ap_addr(A_AP_ABSENT_CNT0, a), 32'h0);
    wr(ap_addr(A_AP_LATE_CNT0, a), 32'h0);
    absent[a] = 0;
    late[a]   = 0;
  end

  // random events of the apertures present
  for (int n = 0; n < 300; n++) begin
    ev_ap_absent = ap_mask_t'($urandom) & AP_PRESENT;
    ev_ap_late   = ap_mask_t'($urandom) & AP_PRESENT;
    for (int a = 0; a < 4; a++) begin
      if (ev_ap_absent[a]) absent[a]++;
      if (ev_ap_late[a]) late[a]++;
    end
    step();
    ev_ap_absent = '0;
    ev_ap_late   = '0;
    if ($urandom_range(5) == 0) step($urandom_range(3));
  end
  read_ap_counters(absent, late, "after events");
  check(absent[0] > 100 && late[0] > 100, "aperture 0 counted events");

  // any write clears one counter, whatever its strobes
  for (int a = 0; a < 4; a++) begin
    wr_strb(ap_addr(A_AP_LATE_CNT0, a), 32'hFFFF_FFFF, 4'h0);
    late[a] = 0;
    read_ap_counters(absent, late, $sformatf("late %0d cleared", a));
    wr_strb(ap_addr(A_AP_ABSENT_CNT0, a), 32'h0, 4'($urandom));
    absent[a] = 0;
    read_ap_counters(absent, late, $sformatf("absent %0d cleared", a));
  end

  // a clear meeting an event leaves 1, and the other counters count on
  for (int a = 0; a < N_APERTURE; a++) begin
    fork
      wr(ap_addr(A_AP_ABSENT_CNT0, a), 32'h0);
      begin
        step();
        ev_ap_absent = AP_PRESENT;
        ev_ap_late   = AP_PRESENT;
        step();
        ev_ap_absent = '0;
        ev_ap_late   = '0;
      end
    join
    for (int b = 0; b < N_APERTURE; b++) begin
      absent[b] = (b == a) ? 1 : absent[b] + 1;
      late[b]++;
    end
    read_ap_counters(absent, late, $sformatf("clear of absent %0d meets an event", a));
    fork
      wr(ap_addr(A_AP_LATE_CNT0, a), 32'h0);
      begin
        step();
        ev_ap_late = 4'(1 << a);
        step();
        ev_ap_late = '0;
      end
    join
    late[a] = 1;
    read_ap_counters(absent, late, $sformatf("clear of late %0d meets an event", a));
  end

  // saturation, preset near the top through a force
  for (int a = 0; a < 4; a++) begin
    wr(ap_addr(A_AP_ABSENT_CNT0, a), 32'h0);
    wr(ap_addr(A_AP_LATE_CNT0, a), 32'h0);
  end
  force u_regs.u_ap.g_aperture[0].g_present.u_absent_cnt.count_r = 32'hFFFF_FFFD;
  force u_regs.u_ap.g_aperture[0].g_present.u_late_cnt.count_r = 32'hFFFF_FFFE;
  step();
  release u_regs.u_ap.g_aperture[0].g_present.u_absent_cnt.count_r;
  release u_regs.u_ap.g_aperture[0].g_present.u_late_cnt.count_r;
  repeat (5) begin
    ev_ap_absent = 4'h1;
    ev_ap_late   = 4'h1;
    step();
    ev_ap_absent = '0;
    ev_ap_late   = '0;
  end
  rd_check(A_AP_ABSENT_CNT0, 32'hFFFF_FFFF, "AP_ABSENT_CNT0 saturates");
  rd_check(A_AP_LATE_CNT0, 32'hFFFF_FFFF, "AP_LATE_CNT0 saturates");
  ev_ap_late = 4'h1;
  step();
  ev_ap_late = '0;
  rd_check(A_AP_LATE_CNT0, 32'hFFFF_FFFF, "saturated counter holds");
  wr(A_AP_LATE_CNT0, 32'h0);
  rd_check(A_AP_LATE_CNT0, 32'h0, "saturated counter clears");
  wr(A_AP_ABSENT_CNT0, 32'h0);

  // absent and late events never count in the error counters or raise an interrupt
  wr(A_IRQ_STATUS, 32'hFFFF_FFFF);
  for (int c = 0; c < NUM_CNT; c++) wr(A_CNT_FIRST + 12'(4 * c), 32'h0);
  ev_ap_absent = AP_PRESENT;
  ev_ap_late   = AP_PRESENT;
  step();
  ev_ap_absent = '0;
  ev_ap_late   = '0;
  rd_check(A_IRQ_STATUS, 32'h0, "absent and late beats raise no interrupt");
  for (int c = 0; c < NUM_CNT; c++) begin
    rd_check(A_CNT_FIRST + 12'(4 * c), 32'h0, $sformatf(
             "error counter 0x%03h untouched", 12'h100 + 12'(4 * c)));
  end
  for (int a = 0; a < 4; a++) begin
    wr(ap_addr(A_AP_ABSENT_CNT0, a), 32'h0);
    wr(ap_addr(A_AP_LATE_CNT0, a), 32'h0);
  end
endtask

// IRQ_STATUS.AP_ABSENT from the absent run of any aperture
task automatic test_ap_irq();
  wr(A_IRQ_ENABLE, 32'h0);
  wr(A_IRQ_STATUS, 32'hFFFF_FFFF);

  for (int a = 0; a < N_APERTURE; a++) begin
    ev_ap_absent_run = 4'(1 << a);
    step();
    ev_ap_absent_run = '0;
    rd_check(A_IRQ_STATUS, 32'(1) << I_AP_ABSENT, $sformatf("AP_ABSENT from aperture %0d", a));
    check(irq === 1'b0, "irq low with AP_ABSENT disabled");
    wr(A_IRQ_STATUS, 32'(1) << I_AP_ABSENT);
    rd_check(A_IRQ_STATUS, 32'h0, "AP_ABSENT cleared");
  end

  // runs of every aperture in one cycle set the bit once
  ev_ap_absent_run = AP_PRESENT;
  step();
  ev_ap_absent_run = '0;
  rd_check(A_IRQ_STATUS, 32'(1) << I_AP_ABSENT, "runs of every aperture set AP_ABSENT");

  // enabled, the irq follows one cycle later
  wr(A_IRQ_ENABLE, 32'(1) << I_AP_ABSENT);
  step();
  check(irq === 1'b1, "irq high with AP_ABSENT enabled");
  rd_check(A_IRQ_ENABLE, 32'(1) << I_AP_ABSENT, "IRQ_ENABLE holds bit 13");

  // a run in the access cycle of the clear wins
  fork
    wr(A_IRQ_STATUS, 32'(1) << I_AP_ABSENT);
    begin
      step();
      ev_ap_absent_run = 4'h1;
      step();
      ev_ap_absent_run = '0;
    end
  join
  rd_check(A_IRQ_STATUS, 32'(1) << I_AP_ABSENT, "absent run beats the clear");
  wr(A_IRQ_STATUS, 32'(1) << I_AP_ABSENT);
  step();
  check(irq === 1'b0, "irq low after the clear");
  wr(A_IRQ_ENABLE, 32'h0);
endtask

// pushes carry the scale and erasure metric of every aperture, and no absent mask
task automatic test_ap_jobs(inout seq_t seq_model);
  logic [31:0] llr[2][4];

  wr(A_CTRL, 32'h1);
  wr(A_IRQ_STATUS, 32'hFFFF_FFFF);
  for (int j = 0; j < 2; j++) begin
    for (int a = 0; a < 4; a++) llr[j][a] = $urandom & JOB_LLR_MASK;
  end

  // two jobs, each written with its own settings before its push
  for (int j = 0; j < 2; j++) begin
    wr(A_JOB_CFG, job_cfg_word(j, 0, 1, 4 + j, 8'hC0 + j));
    wr(A_JOB_COUNT, 32'h1);
    wr(A_JOB_LLR, llr[j][0]);
    for (int a = 1; a < 4; a++) wr(ap_addr(A_JOB_LLR_AP0, a), llr[j][a]);
    wr(A_JOB_CMD, 32'h1);
  end

  // later writes leave the queued jobs as pushed
  wr(A_JOB_LLR, 32'h0);
  for (int a = 1; a < 4; a++) wr(ap_addr(A_JOB_LLR_AP0, a), 32'h0);

  for (int j = 0; j < 2; j++) begin
    while (!desc_valid) step();
    check(desc.job == 8'hC0 + j, $sformatf("job %0d at the head", j));
    for (int a = 0; a < 4; a++) begin
      logic [31:0] want;
      want = AP_PRESENT[a] ? llr[j][a] : 32'h0;
      check_eq(32'(desc.scale[a]), want[7:0], $sformatf("job %0d scale of aperture %0d", j, a));
      check_eq(32'(desc.erase[a]), 32'(want[27:16]), $sformatf(
               "job %0d erasure metric of aperture %0d", j, a));
    end
    check(desc.absent === '0, "the job manager gives no absent apertures");
    take(seq_model);
  end
  check_job_status(0, 0, "both jobs ended by count");

  wr(A_JOB_LLR, JOB_LLR_RESET);
  for (int a = 1; a < 4; a++) wr(ap_addr(A_JOB_LLR_AP0, a), JOB_LLR_RESET);
  wr(A_CTRL, 32'h0);
  wr(A_IRQ_STATUS, 32'hFFFF_FFFF);
endtask
