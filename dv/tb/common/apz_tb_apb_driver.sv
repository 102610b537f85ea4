module apz_tb_apb_driver (
    input  logic        i_clk,
    input  logic        i_rst_n,
    output logic        o_psel,
    output logic        o_penable,
    output logic        o_pwrite,
    output logic [11:0] o_paddr,
    output logic [31:0] o_pwdata,
    output logic [ 3:0] o_pstrb,
    output logic [ 2:0] o_pprot,
    input  logic        i_pready,
    input  logic [31:0] i_prdata,
    input  logic        i_pslverr
);
  import apz_tb_pkg::*;

  typedef struct packed {
    logic        write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
  } apb_cmd_t;

  typedef struct packed {
    logic [31:0] data;
    logic        slverr;
  } apb_result_t;

  typedef enum logic [1:0] {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS
  } apb_state_e;

  apb_cmd_t        commands       [$];
  apb_result_t     results        [longint unsigned];
  longint unsigned issued = 0;
  longint unsigned completed = 0;
  longint unsigned slverr_count = 0;
  longint unsigned access_cycles = 0;
  apb_state_e      state = APB_IDLE;

  function automatic void drive(input apb_cmd_t command);
    o_psel    <= 1'b1;
    o_penable <= 1'b0;
    o_pwrite  <= command.write;
    o_paddr   <= command.addr;
    o_pwdata  <= command.write ? command.data : 32'h0;
    o_pstrb   <= command.write ? command.strb : 4'h0;
    o_pprot   <= 3'b000;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      commands.delete();
      completed = issued;
      state = APB_IDLE;
      o_psel    <= 1'b0;
      o_penable <= 1'b0;
    end else begin
      case (state)
        APB_IDLE: begin
          if (commands.size() != 0) begin
            drive(commands[0]);
            state = APB_SETUP;
          end
        end
        APB_SETUP: begin
          o_penable <= 1'b1;
          state = APB_ACCESS;
        end
        default: begin
          access_cycles++;
          if (i_pready) begin
            apb_result_t result;
            result.data = i_prdata;
            result.slverr = i_pslverr;
            if (i_pslverr) slverr_count++;
            results[completed] = result;
            completed++;
            void'(commands.pop_front());
            if (commands.size() != 0) begin
              drive(commands[0]);
              state = APB_SETUP;
            end else begin
              o_psel    <= 1'b0;
              o_penable <= 1'b0;
              state = APB_IDLE;
            end
          end
        end
      endcase
    end
  end

  task automatic transfer(input apb_cmd_t command, output apb_result_t result);
    longint unsigned ticket;
    ticket = issued;
    issued++;
    commands.push_back(command);
    while (completed <= ticket) @(posedge i_clk);
    result = results[ticket];
    results.delete(ticket);
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       output logic slverr);
    apb_cmd_t    command;
    apb_result_t result;
    command.write = 1'b1;
    command.addr = addr;
    command.data = data;
    command.strb = strb;
    transfer(command, result);
    slverr = result.slverr;
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output logic slverr);
    apb_cmd_t    command;
    apb_result_t result;
    command.write = 1'b0;
    command.addr = addr;
    command.data = '0;
    command.strb = '0;
    transfer(command, result);
    data = result.data;
    slverr = result.slverr;
  endtask

  a_response_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_psel && o_penable |->
      !$isunknown({i_pready, i_pslverr}))
  else fail("apb: unknown pready or pslverr in the access phase");
  a_read_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_psel && o_penable && i_pready &&
      !o_pwrite |-> !$isunknown(i_prdata))
  else fail("apb: unknown read data");

endmodule
