module apz_ileave_wbuf #(
    parameter int unsigned WIDTH = 12,
    parameter int unsigned DEPTH = 945,
    parameter int unsigned AW = $clog2(DEPTH)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_re,
    input  logic [   AW-1:0] i_raddr,
    output logic [WIDTH-1:0] o_rdata,
    input  logic             i_we,
    input  logic [   AW-1:0] i_waddr,
    input  logic [WIDTH-1:0] i_wdata
);

  localparam int unsigned PACK = apz_ram_pkg::regfile_entries(WIDTH, DEPTH);
  localparam int unsigned LANE_BITS = $clog2(PACK);

  if (PACK == 1) begin : g_direct
    apz_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH),
        .AW   (AW)
    ) u_ram (
        .i_clk  (i_clk),
        .i_re   (i_rst_n && i_re),
        .i_raddr(i_raddr),
        .o_rdata(o_rdata),
        .i_we   (i_rst_n && i_we),
        .i_waddr(i_waddr),
        .i_wdata(i_wdata),
        .i_wmask('1)
    );
  end else begin : g_held
    // every write is parked here and reaches the macro in a later cycle whose read is in
    // another word, because the macro leaves a read undefined while another entry of its word
    // is written, and PACK + 1 entries never overflow, because a cycle that writes nothing to
    // the macro has every parked entry in the read's word
    localparam int unsigned ENTRIES = PACK + 1;

    logic [ENTRIES-1:0]            valid_r;
    logic [ENTRIES-1:0][   AW-1:0] addr_r;
    logic [ENTRIES-1:0][WIDTH-1:0] data_r;
    logic                          fwd_r;
    logic [  WIDTH-1:0]            fwd_data_r;

    logic [ENTRIES-1:0]            first;
    logic [ENTRIES-1:0]            other_word;
    logic [ENTRIES-1:0]            second;
    logic [     AW-1:0]            first_addr;
    logic [  WIDTH-1:0]            first_data;
    logic [     AW-1:0]            second_addr;
    logic [  WIDTH-1:0]            second_data;
    logic                          first_blocked;
    logic [ENTRIES-1:0]            pick;
    logic [ENTRIES-1:0]            fwd;
    logic [ENTRIES-1:0]            same;
    logic [ENTRIES-1:0]            free;
    logic [ENTRIES-1:0]            alloc;
    logic [ENTRIES-1:0]            load;
    logic                          ram_we;
    logic [     AW-1:0]            ram_waddr;
    logic [  WIDTH-1:0]            ram_wdata;
    logic [  WIDTH-1:0]            fwd_data;
    logic [  WIDTH-1:0]            ram_rdata;

    // parked entry of a one-hot select, zero for none
    function automatic void parked(input logic [ENTRIES-1:0] sel,
                                   input logic [ENTRIES-1:0][AW-1:0] entry_addr,
                                   input logic [ENTRIES-1:0][WIDTH-1:0] entry_data,
                                   output logic [AW-1:0] addr, output logic [WIDTH-1:0] data);
      addr = '0;
      data = '0;
      for (int i = 0; i < ENTRIES; i++) begin
        if (sel[i]) begin
          addr = entry_addr[i];
          data = entry_data[i];
        end
      end
    endfunction

    // the lowest entry, and the lowest in another word, come from flops alone, so the read only
    // chooses between them late in the cycle
    always_comb begin
      first = valid_r & (~valid_r + 1'b1);
      parked(first, addr_r, data_r, first_addr, first_data);
      for (int i = 0; i < ENTRIES; i++) begin
        other_word[i] = valid_r[i] && (addr_r[i] >> LANE_BITS) != (first_addr >> LANE_BITS);
      end
      second = other_word & (~other_word + 1'b1);
      parked(second, addr_r, data_r, second_addr, second_data);
    end

    // macro write and parked reads
    always_comb begin
      first_blocked = i_re && (first_addr >> LANE_BITS) == (i_raddr >> LANE_BITS);
      pick          = first_blocked ? second : first;
      ram_we        = i_rst_n && (|pick);
      ram_waddr     = first_blocked ? second_addr : first_addr;
      ram_wdata     = first_blocked ? second_data : first_data;
      fwd_data      = '0;
      for (int i = 0; i < ENTRIES; i++) begin
        fwd[i]  = valid_r[i] && i_re && addr_r[i] == i_raddr;
        same[i] = valid_r[i] && i_we && addr_r[i] == i_waddr;
        if (fwd[i]) fwd_data = data_r[i];
      end
    end

    // a write to a parked address replaces its data, any other takes the lowest free entry
    always_comb begin
      free  = ~valid_r | pick;
      alloc = free & (~free + 1'b1);
      load  = (|same) ? same : alloc & {ENTRIES{i_we}};
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r <= '0;
        fwd_r   <= 1'b0;
      end else begin
        valid_r <= (valid_r & ~pick) | load;
        if (i_re) fwd_r <= |fwd;
      end
    end

    always_ff @(posedge i_clk) begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (load[i]) begin
          addr_r[i] <= i_waddr;
          data_r[i] <= i_wdata;
        end
      end
      if (i_re) fwd_data_r <= fwd_data;
    end

    apz_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH),
        .AW   (AW)
    ) u_ram (
        .i_clk  (i_clk),
        .i_re   (i_rst_n && i_re),
        .i_raddr(i_raddr),
        .o_rdata(ram_rdata),
        .i_we   (ram_we),
        .i_waddr(ram_waddr),
        .i_wdata(ram_wdata),
        .i_wmask('1)
    );

    // parked read data
    assign o_rdata = fwd_r ? fwd_data_r : ram_rdata;

`ifndef SYNTHESIS
    a_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_we |-> (|same) || (|free))
    else $error("apz_ileave_wbuf: no free entry for a write");

    a_distinct :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(same) && $onehot0(fwd))
    else $error("apz_ileave_wbuf: two parked writes to one address");
`endif
  end

`ifndef SYNTHESIS
  a_same_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_re && i_we && i_raddr == i_waddr))
  else $error("apz_ileave_wbuf: read and write of address %0d in one cycle", i_raddr);
`endif

endmodule
