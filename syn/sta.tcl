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
report_worst "ten worst endpoints" -group_path_count 10 -endpoint_path_count 1

# the worst path from each unit of the top level to each other unit
if {$::env(UNIT) == "apz_scppm"} {
  set units [dict create]
  foreach cell [get_cells *] {
    if {[regexp {^(u_[a-z_]+)\.} [get_full_name $cell] -> unit]} { dict set units $unit 1 }
  }
  foreach from [dict keys $units] {
    set launch [concat [get_pins -quiet "${from}.*/CLK"] [get_pins -quiet "${from}.*/clk"]]
    foreach to [dict keys $units] {
      set capture [get_pins -quiet "${to}.*/D"]
      if {$from == $to || [llength $launch] == 0 || [llength $capture] == 0} continue
      foreach path [find_timing_paths -path_delay max -from $launch -to $capture] {
        puts [format "between units %s -> %s: %s -> %s, slack %.1f ps" $from $to \
          [get_full_name [get_property $path startpoint]] \
          [get_full_name [get_property $path endpoint]] [get_property $path slack]]
      }
    }
  }
}
