module apz_tb_axi_slave #(
    parameter logic [31:0] SEED = 32'd3
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_awvalid,
    output logic         o_awready,
    input  logic [ 39:0] i_awaddr,
    input  logic [  7:0] i_awlen,
    input  logic [  2:0] i_awsize,
    input  logic [  1:0] i_awburst,
    input  logic [  3:0] i_awid,
    input  logic [  3:0] i_awcache,
    input  logic [  2:0] i_awprot,
    input  logic         i_wvalid,
    output logic         o_wready,
    input  logic [127:0] i_wdata,
    input  logic [ 15:0] i_wstrb,
    input  logic         i_wlast,
    output logic         o_bvalid,
    input  logic         i_bready,
    output logic [  1:0] o_bresp,
    output logic [  3:0] o_bid
);
  import apz_tb_pkg::*;

  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam longint unsigned NEVER = 64'hFFFF_FFFF_FFFF_FFFF;

  typedef struct {
    longint unsigned addr;
    int unsigned     len;
    int unsigned     id;
    logic [1:0]      resp;
    bit              drop;
    int unsigned     beats_written;
    longint unsigned aw_cycle;
    longint unsigned last_w_cycle;
    longint unsigned b_cycle;
  } burst_t;

  typedef struct packed {
    logic [127:0] data;
    logic [15:0]  strb;
  } w_beat_t;

  // knobs, set by the test at any time
  int unsigned     aw_ready_percent = 100;
  int unsigned     w_ready_percent = 100;
  int unsigned     b_valid_percent = 100;
  bit              aw_stall = 1'b0;
  bit              w_stall = 1'b0;
  bit              b_stall = 1'b0;
  // an offered address or beat waits at most this many cycles, over every other knob (0: no bound)
  int unsigned     ready_wait_max = 0;
  int unsigned     resp_delay = 0;
  int unsigned     resp_jitter = 0;
  int unsigned     error_bursts[$];
  int unsigned     dropped_bursts[$];
  // for the negative self-test only: answer at the address handshake
  bit              early_response = 1'b0;

  // results
  logic [7:0]      mem[longint unsigned];
  burst_t          bursts[$];
  longint unsigned cycle = 0;
  longint unsigned beats_accepted = 0;
  longint unsigned responses_sent = 0;

  int unsigned     data_order[$];
  w_beat_t         w_pending[$];
  int unsigned     resp_order[$];
  longint unsigned resp_due[$];
  logic [31:0]     rng = SEED;
  longint unsigned aw_stall_until = 0;
  longint unsigned w_stall_until = 0;
  longint unsigned b_stall_until = 0;
  int unsigned     aw_waited = 0;
  int unsigned     w_waited = 0;

  // memory access
  function automatic bit written(input longint unsigned addr);
    return mem.exists(addr);
  endfunction

  function automatic logic [7:0] read_byte(input longint unsigned addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  function automatic logic [31:0] read_u32(input longint unsigned addr);
    return {read_byte(addr + 3), read_byte(addr + 2), read_byte(addr + 1), read_byte(addr)};
  endfunction

  function automatic void clear_memory();
    mem.delete();
  endfunction

  function automatic void inject_error(input int unsigned burst_no);
    error_bursts.push_back(burst_no);
  endfunction

  function automatic void drop_response(input int unsigned burst_no);
    dropped_bursts.push_back(burst_no);
  endfunction

  // a withheld response also holds every later one, because all bursts share one id
  function automatic void release_dropped();
    foreach (resp_due[i]) if (resp_due[i] == NEVER) resp_due[i] = cycle;
  endfunction

  // channel stalls measured from now
  function automatic void stall_aw(input int unsigned cycles);
    aw_stall_until = cycle + cycles;
  endfunction

  function automatic void stall_w(input int unsigned cycles);
    w_stall_until = cycle + cycles;
  endfunction

  function automatic void stall_b(input int unsigned cycles);
    b_stall_until = cycle + cycles;
  endfunction

  function automatic bit listed(input int unsigned list[$], input int unsigned value);
    foreach (list[i]) if (list[i] == value) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void schedule_response(input int unsigned burst_no);
    longint unsigned due;
    due = cycle + resp_delay + ((resp_jitter != 0) ? (rng % (resp_jitter + 1)) : 0);
    if (resp_due.size() != 0 && due < resp_due[$]) due = resp_due[$];
    if (bursts[burst_no].drop) due = NEVER;
    resp_order.push_back(burst_no);
    resp_due.push_back(due);
  endfunction

  // write beats meet their addresses in order
  function automatic void pair_beats();
    while (w_pending.size() != 0 && data_order.size() != 0) begin
      int unsigned     burst_no;
      longint unsigned beat_addr;
      w_beat_t         beat;
      burst_no = data_order[0];
      beat = w_pending.pop_front();
      beat_addr = (bursts[burst_no].addr & ~64'hF) + 16 * bursts[burst_no].beats_written;
      for (int b = 0; b < 16; b++) if (beat.strb[b]) mem[beat_addr+b] = beat.data[8*b+:8];
      bursts[burst_no].beats_written++;
      if (bursts[burst_no].beats_written == bursts[burst_no].len + 1) begin
        void'(data_order.pop_front());
        bursts[burst_no].last_w_cycle = cycle;
        if (!early_response) schedule_response(burst_no);
      end
    end
  endfunction

  always @(posedge i_clk) begin
    cycle++;
    if (!i_rst_n) begin
      data_order.delete();
      w_pending.delete();
      resp_order.delete();
      resp_due.delete();
      aw_waited = 0;
      w_waited = 0;
      o_awready <= 1'b0;
      o_wready  <= 1'b0;
      o_bvalid  <= 1'b0;
      o_bresp   <= RESP_OKAY;
      o_bid     <= '0;
    end else begin
      // address
      if (i_awvalid && o_awready) begin
        burst_t burst;
        int unsigned burst_no;
        burst_no = bursts.size();
        burst.addr = i_awaddr;
        burst.len = i_awlen;
        burst.id = i_awid;
        burst.resp = listed(error_bursts, burst_no) ? RESP_SLVERR : RESP_OKAY;
        burst.drop = listed(dropped_bursts, burst_no);
        burst.beats_written = 0;
        burst.aw_cycle = cycle;
        burst.last_w_cycle = NEVER;
        burst.b_cycle = NEVER;
        bursts.push_back(burst);
        data_order.push_back(burst_no);
        if (early_response) schedule_response(burst_no);
      end

      // data
      if (i_wvalid && o_wready) begin
        w_beat_t beat;
        beat.data = i_wdata;
        beat.strb = i_wstrb;
        w_pending.push_back(beat);
        beats_accepted++;
      end
      pair_beats();

      // response
      if (o_bvalid && i_bready) begin
        bursts[resp_order[0]].b_cycle = cycle;
        void'(resp_order.pop_front());
        void'(resp_due.pop_front());
        responses_sent++;
      end
      rng = rng_next(rng);
      if (!o_bvalid || i_bready) begin
        if (resp_order.size() != 0 && resp_due[0] <= cycle && !b_stall && cycle >= b_stall_until &&
            rng_percent(rng, b_valid_percent)) begin
          o_bvalid <= 1'b1;
          o_bresp  <= bursts[resp_order[0]].resp;
          o_bid    <= 4'(bursts[resp_order[0]].id);
        end else begin
          o_bvalid <= 1'b0;
        end
      end

      aw_waited = (i_awvalid && !o_awready) ? aw_waited + 1 : 0;
      w_waited = (i_wvalid && !o_wready) ? w_waited + 1 : 0;
      rng = rng_next(rng);
      o_awready <= (!aw_stall && cycle >= aw_stall_until && rng_percent(rng, aw_ready_percent)) ||
          (ready_wait_max != 0 && aw_waited >= ready_wait_max);
      rng = rng_next(rng);
      o_wready <= (!w_stall && cycle >= w_stall_until && rng_percent(rng, w_ready_percent)) ||
          (ready_wait_max != 0 && w_waited >= ready_wait_max);
    end
  end

  apz_tb_axi_check u_check (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_awvalid(i_awvalid),
      .i_awready(o_awready),
      .i_awaddr (i_awaddr),
      .i_awlen  (i_awlen),
      .i_awsize (i_awsize),
      .i_awburst(i_awburst),
      .i_awid   (i_awid),
      .i_awcache(i_awcache),
      .i_awprot (i_awprot),
      .i_wvalid (i_wvalid),
      .i_wready (o_wready),
      .i_wdata  (i_wdata),
      .i_wstrb  (i_wstrb),
      .i_wlast  (i_wlast),
      .i_bvalid (o_bvalid),
      .i_bready (i_bready),
      .i_bresp  (o_bresp),
      .i_bid    (o_bid)
  );

endmodule
