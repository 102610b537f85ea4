module apz_binding_watch
  import apz_pkg::*;
(
    input logic            i_clk,
    input logic            i_rst_n,
    input longint unsigned i_cycle,
    input logic            i_valid,
    input logic            i_ready,
    input desc_t           i_desc
);

  always @(posedge i_clk) begin
    if (i_rst_n && i_valid && i_ready) apz_binding_pkg::bound_cycle[int'(i_desc.seq)] = i_cycle;
  end

endmodule

// the take from the channel store, which binds a codeword to a slot and starts its watchdog. The
// cycle is the testbench's own count, so that a binding lines up with its APB access phases.
bind apz_iterctl apz_binding_watch u_binding_watch (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_cycle(tb_top.cycle),
    .i_valid(i_rdy_valid),
    .i_ready(o_rdy_ready),
    .i_desc (i_rdy_desc)
);
