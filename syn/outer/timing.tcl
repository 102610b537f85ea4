set out $::env(OUT)
set top $::env(TOP)
set name $::env(NAME)
foreach lib [glob $out/lib/*.lib] { read_liberty $lib }
read_verilog $out/$name.v
link_design $top
create_clock -name clk -period 1876 [get_ports i_clk]
set_load 2.0 [all_outputs]
puts "$name: 1876 ps, register to register, ASAP7 RVT SS"
report_checks -from [all_registers -clock_pins] -to [all_registers -data_pins] -path_delay max \
  -fields {fanout} -digits 1
report_worst_slack -max -digits 1
