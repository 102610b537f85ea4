module apz_inner_wstore
  import apz_pkg::*;
  import apz_inner_pkg::*;
#(
    parameter int unsigned DELAY = 11
) (
    input logic i_clk,
    input logic i_rst_n,

    // forward inputs, written DELAY cycles later with the loop results
    input sym_t     [MAX_SEGS-1:0] i_sym,
    input llr_t     [IL_LANES-1:0] i_prior,
    input logic                    i_wr,
    input ws_addr_t                i_waddr,
    input rec_par_t [MAX_SEGS-1:0] i_beta_par,
    input sm_t      [MAX_SEGS-1:0] i_alpha,

    // backward reads, data on the next cycle
    input  logic      i_rd,
    input  ws_addr_t  i_raddr,
    output ws_entry_t o_entry
);

  wstore_input_t [DELAY-1:0] delay_r;
  ws_entry_t                 entry;

  // the inputs wait for the loop stage, so one write stores a step with its beta parameters and
  // alpha, and the backward pass needs no super-gamma tree of its own
  always_ff @(posedge i_clk) begin
    delay_r <= {delay_r[DELAY-2:0], wstore_input_t'({i_sym, i_prior})};
  end

  always_comb begin
    entry.sym      = delay_r[DELAY-1].sym;
    entry.prior    = delay_r[DELAY-1].prior;
    entry.beta_par = i_beta_par;
    entry.alpha    = i_alpha;
  end

  apz_ram_1r1w #(
      .WIDTH(WS_W),
      .DEPTH(WS_DEPTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (i_rst_n && i_rd),
      .i_raddr(i_raddr),
      .o_rdata(o_entry),
      .i_we   (i_rst_n && i_wr),
      .i_waddr(i_waddr),
      .i_wdata(entry),
      .i_wmask({WS_W{1'b1}})
  );

`ifndef SYNTHESIS
  // the forward pass writes one window while the backward pass reads the other
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd && i_wr |-> i_raddr[WS_AW-1] != i_waddr[WS_AW-1]);
`endif

endmodule
