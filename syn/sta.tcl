# slow-corner timing of the synthesized netlist, before placement and without wires
set platform $::env(FLOW_HOME)/platforms/asap7
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach lef [glob $platform/lef/fakeram7_*.lef $platform/lef/fakeregfile_*.lef] { read_lef $lef }
foreach lib $::env(SYN_LIBS) { read_liberty $lib }
read_verilog $::env(SYN_NETLIST)
link_design $::env(UNIT)
read_sdc $::env(SYN_SDC)

proc report_worst {label args} {
  set paths [find_timing_paths -path_delay max {*}$args]
  if {[llength $paths] == 0} {
    puts "$label: no timed path"
    exit 1
  }
  foreach path $paths {
    puts [format "%s: %s -> %s, slack %.1f ps" $label \
      [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]] [get_property $path slack]]
  }
}

puts "$::env(UNIT): ASAP7 RVT SS, 0.63 V, 100 C, 1876 ps"
report_worst "netlist as synthesized"

# synthesis leaves high-fanout nets (resets, macro address and enables) on one small driver, so
# they are sized and buffered as the flow does after placement before the design is timed
repair_design
report_checks -path_delay max -digits 1
report_tns -digits 1
report_worst "worst setup"
report_worst "worst register to register" -from [all_registers -clock_pins] \
  -to [all_registers -data_pins]
