# a sub-module timed alone: its ports face registers of the enclosing unit on the same clock
create_clock -name i_clk -period 1876 [get_ports i_clk]

set inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R $inputs

# an input leaves a flop: ASAP7 DFFHQN clock-to-q at the slow corner is about 90 ps at a light load
set_input_delay -max 100 -clock i_clk $inputs

# an output feeds the next stage's logic, which keeps about a third of the period
set_output_delay -max 600 -clock i_clk [all_outputs]

# Clock uncertainty. A setup check covers 30 ps of period jitter from the 533 MHz source and
# 20 ps of on-chip variation between the launch and capture branches, which the two library
# corners do not model. A hold check compares one edge with itself, so it carries the variation
# alone.
set_clock_uncertainty -setup 50 [get_clocks i_clk]
set_clock_uncertainty -hold 20 [get_clocks i_clk]

# each output drives a few gate inputs of the neighbouring unit and a short wire
set_load 4 [all_outputs]

# the enclosing unit's flops sit on the same tree as this module's, so the minimum delays are
# taken from the clock pin of one of its registers on a second clock, as the unit constraints explain
set reference {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match "fake*" [get_property [get_cells -of_objects $pin] ref_name]]} continue
  if {$reference eq "" || [string compare [get_full_name $pin] [get_full_name $reference]] < 0} {
    set reference $pin
  }
}

if {$reference ne ""} {
  create_clock -name i_clk_hold -period 1876 -add [get_ports i_clk]
  set_input_delay -min 30 -clock i_clk_hold -reference_pin $reference -add_delay $inputs
  set_output_delay -min -10 -clock i_clk_hold -reference_pin $reference -add_delay \
    [all_outputs]
  set_false_path -setup -from [get_clocks i_clk_hold]
  set_false_path -setup -to [get_clocks i_clk_hold]

  # the second clock times the port paths alone, as in the unit constraints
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
