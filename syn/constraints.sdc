# 533 MHz, the subsystem's single clock
create_clock -name i_clk -period 1876 [get_ports i_clk]

set inputs [delete_from_list [all_inputs] [get_ports i_clk]]

# every input comes from a small buffer in the neighbouring block, on the same clock
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R $inputs

# the driving block may spend about 30% of the period after its clock edge
set_input_delay -max 560 -clock i_clk $inputs
# the neighbouring blocks hang on the same clock tree, so their flops launch and capture an
# insertion delay after the ideal edge, as ours do once the clock is propagated. a virtual clock's
# latency without -source is dropped after the clock tree is built, so the insertion delay is added
# to the minimum delays instead, and the maximum delays keep the ideal edge. 60 ps is the smallest
# insertion delay of a unit laid out alone (apz_jobmgr, 63 ps at the fast corner).
set clock_insertion 60

# fastest arrival is a flop straight to the port: ASAP7 DFFHQN clock-to-q is about 34 ps at the
# fast corner, rounded down
set_input_delay -min [expr {$clock_insertion + 30}] -clock i_clk $inputs

# the receiving block keeps about 30% of the period for its own logic ahead of its flops
set_output_delay -max 560 -clock i_clk [all_outputs]
# the receiving flop may sit right at the port, and its hold time is under 10 ps at the fast corner
set_output_delay -min [expr {-($clock_insertion + 10)}] -clock i_clk [all_outputs]
