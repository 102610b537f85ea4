# 533 MHz, the subsystem's single clock
create_clock -name i_clk -period 1876 [get_ports i_clk]

set inputs [delete_from_list [all_inputs] [get_ports i_clk]]

# every input comes from a small buffer in the neighbouring block, on the same clock
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R $inputs

# the driving block may spend about 30% of the period after its clock edge
set_input_delay -max 560 -clock i_clk $inputs

# the receiving block keeps about 30% of the period for its own logic ahead of its flops
set_output_delay -max 560 -clock i_clk [all_outputs]

# Clock uncertainty. A setup check covers 30 ps of period jitter from the 533 MHz source and
# 20 ps of on-chip variation between the launch and capture branches, which the two library
# corners do not model. A hold check compares one edge with itself, so it carries the variation
# alone.
set_clock_uncertainty -setup 50 [get_clocks i_clk]
set_clock_uncertainty -hold 20 [get_clocks i_clk]

# each output drives a few gate inputs of the neighbouring unit and a short wire
set_load 4 [all_outputs]

# reference register for the minimum delays, the first by name that is not a RAM macro
set reference {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match "fake*" [get_property [get_cells -of_objects $pin] ref_name]]} continue
  if {$reference eq "" || [string compare [get_full_name $pin] [get_full_name $reference]] < 0} {
    set reference $pin
  }
}

# the chip tree balances the neighbouring flops with this unit's own, so the minimum delays start
# from the clock at one of this unit's registers, on a second clock of the same port. a reference
# pin on i_clk would move the maximum delays as well, and those keep the ideal edge.
# clock-to-q at the fast corner is about 34 ps (DFFHQN), and the hold time of a flop under 10 ps
if {$reference ne ""} {
  create_clock -name i_clk_hold -period 1876 -add [get_ports i_clk]
  set_input_delay -min 30 -clock i_clk_hold -reference_pin $reference -add_delay $inputs
  set_output_delay -min -10 -clock i_clk_hold -reference_pin $reference -add_delay \
    [all_outputs]

  # the second clock carries hold checks alone, because its setup checks would repeat those of i_clk
  set_false_path -setup -from [get_clocks i_clk_hold]
  set_false_path -setup -to [get_clocks i_clk_hold]

  # the second clock stops at every other register and macro, and is cut at the reference
  # register's own data pins, so that it times the port paths alone. otherwise every path between
  # two registers would also be checked across the clocks, with the port allowance below
  set others {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    if {[get_full_name $pin] ne [get_full_name $reference]} { lappend others $pin }
  }
  if {$others ne ""} {
    set_sense -type clock -stop_propagation -clocks [get_clocks i_clk_hold] $others
  }
  set reference_cell [get_cells -of_objects $reference]
  set reference_data {}
  foreach pin [get_pins -of_objects $reference_cell -filter "direction == input"] {
    if {[get_full_name $pin] ne [get_full_name $reference]} { lappend reference_data $pin }
  }
  set_false_path -hold -from [get_clocks i_clk_hold] \
    -through [get_pins -of_objects $reference_cell -filter "direction == output"]
  set_false_path -hold -to [get_clocks i_clk_hold] -through $reference_data

  # the reference register stands for the whole tree of the unit, so a port's hold check also
  # carries 40 ps for the skew between it and the register that the port meets
  set_clock_uncertainty -hold 60 -from [get_clocks i_clk_hold] -to [get_clocks i_clk]
  set_clock_uncertainty -hold 60 -from [get_clocks i_clk] -to [get_clocks i_clk_hold]
} else {
  set_input_delay -min 30 -clock i_clk $inputs
  set_output_delay -min -10 -clock i_clk [all_outputs]
}
