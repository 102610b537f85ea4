set out $::env(OUT)
set top $::env(TOP)
foreach lib [glob $out/lib/*.lib] { read_liberty $lib }
read_verilog $out/$top.v
link_design $top
create_clock -name clk -period 1876 [get_ports i_clk]

# inputs come from pipeline registers, so they arrive a clock-to-q after the edge
set_input_delay 60 -clock clk [delete_from_list [all_inputs] [get_ports i_clk]]
set_load 2.0 [all_outputs]
puts "$top, 1876 ps, ASAP7 RVT SS"
report_checks -from [all_registers -clock_pins] -to [all_registers -data_pins] -path_delay max \
  -fields {fanout} -digits 1
report_checks -from [all_inputs] -to [all_registers -data_pins] -path_delay max -digits 1
report_worst_slack -max -digits 1
