# a sub-module timed alone: its ports face registers of the enclosing unit on the same clock
create_clock -name i_clk -period 1876 [get_ports i_clk]

set inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R $inputs

# an input leaves a flop: ASAP7 DFFHQN clock-to-q at the slow corner is about 90 ps at a light load
set_input_delay -max 100 -clock i_clk $inputs

# the enclosing unit's flops sit on the same clock tree, so the minimum delays carry its insertion
# delay at the fast corner, as the unit constraints explain
set clock_insertion 60
set_input_delay -min [expr {$clock_insertion + 30}] -clock i_clk $inputs

# an output feeds the next stage's logic, which keeps about a third of the period
set_output_delay -max 600 -clock i_clk [all_outputs]
set_output_delay -min [expr {-($clock_insertion + 10)}] -clock i_clk [all_outputs]
