// axi4 write slave with a byte memory, random back-pressure and delayed in-order responses
module tb_dma_slave (
    input logic i_clk,
    input logic i_rst_n,

    // knobs
    input int i_aw_pct,
    input int i_w_pct,
    input bit i_aw_stall,
    input bit i_w_stall,
    input int i_b_min,
    input int i_b_max,
    input int i_err_at,
    input int i_drop_at,

    input  logic         i_awvalid,
    output logic         o_awready,
    input  logic [ 39:0] i_awaddr,
    input  logic [  7:0] i_awlen,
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

  typedef struct {
    logic [39:0] addr;
    int          len;
    int          index;
  } burst_t;

  typedef struct {
    longint     due;
    logic [1:0] resp;
    bit         drop;
  } resp_t;

  byte unsigned mem         [logic [39:0]];
  burst_t       aw_queue    [$];
  resp_t        b_queue     [$];
  int           w_beat;
  int           aw_index;
  longint       cycle;
  longint       last_due;
  int           bursts_done;

  assign o_bid = 4'd0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_queue.delete();
      b_queue.delete();
      w_beat <= 0;
      aw_index <= 0;
      cycle <= 0;
      last_due <= 0;
      bursts_done <= 0;
      o_awready <= 1'b0;
      o_wready <= 1'b0;
      o_bvalid <= 1'b0;
      o_bresp <= 2'b00;
    end else begin
      burst_t burst;
      resp_t  resp;
      int     delay;
      longint due;
      cycle <= cycle + 1;

      // address
      if (i_awvalid && o_awready) begin
        burst.addr  = i_awaddr;
        burst.len   = int'(i_awlen);
        burst.index = aw_index;
        aw_queue.push_back(burst);
        aw_index <= aw_index + 1;
      end

      // data, written at acceptance
      if (i_wvalid && o_wready) begin
        burst = aw_queue[0];
        for (int b = 0; b < 16; b++) begin
          if (i_wstrb[b]) mem[burst.addr+40'(16*w_beat+b)] = i_wdata[8*b+:8];
        end
        if (i_wlast) begin
          delay = i_b_min + int'($urandom_range(i_b_max - i_b_min));
          due   = cycle + longint'(delay);
          if (due <= last_due) due = last_due + 1;
          last_due <= due;
          resp.due  = due;
          resp.resp = (burst.index == i_err_at) ? 2'b10 : 2'b00;
          resp.drop = (burst.index == i_drop_at);
          b_queue.push_back(resp);
          void'(aw_queue.pop_front());
          w_beat <= 0;
        end else begin
          w_beat <= w_beat + 1;
        end
      end

      // response, in order
      if (o_bvalid && i_bready) begin
        void'(b_queue.pop_front());
        bursts_done <= bursts_done + 1;
      end
      if (b_queue.size() > 0 && b_queue[0].due <= cycle && !b_queue[0].drop) begin
        o_bvalid <= 1'b1;
        o_bresp  <= b_queue[0].resp;
      end else begin
        o_bvalid <= 1'b0;
      end

      // readiness for the next cycle, data only behind an accepted address
      o_awready <= !i_aw_stall && (int'($urandom_range(99)) < i_aw_pct);
      o_wready  <= !i_w_stall && (aw_queue.size() > 0) && (int'($urandom_range(99)) < i_w_pct);
    end
  end

endmodule
