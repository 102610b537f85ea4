# the finish report gives the worst slack over both corners, so each corner is timed again here
source [file join [file dirname [info script]] hold_clock.tcl]
set failures 0
set summary [open $::env(REPORTS_DIR)/pnr_check.txt w]

proc figure {text} {
  puts "pnr check: $text"
  puts $::summary $text
}

proc fail {text} {
  incr ::failures
  figure "FAIL $text"
}

proc read_report {dir name} {
  set path $::env($dir)/$name
  if {![file readable $path]} {
    fail "$name is missing"
    return ""
  }
  set channel [open $path]
  set text [read $channel]
  close $channel
  return $text
}

# the lines of a report_metrics section, between its heading and the next ruled line
proc section {text heading} {
  set lines {}
  set inside 0
  foreach line [split $text "\n"] {
    if {$inside == 0 && $line eq $heading} {
      set inside 1
    } elseif {$inside == 1 && [string match "-----*" $line]} {
      set inside 2
    } elseif {$inside == 2} {
      if {[string match "=====*" $line]} break
      if {[string trim $line] ne ""} { lappend lines $line }
    }
  }
  if {$inside != 2} { fail "6_finish.rpt has no section '$heading'" }
  return $lines
}

# every line of the section must match one of the patterns, and every pattern must be found
proc parse_section {text heading patterns} {
  set values [dict create]
  foreach line [section $text $heading] {
    set matched 0
    foreach {name pattern} $patterns {
      if {[regexp -- $pattern $line -> value]} {
        dict set values $name $value
        set matched 1
        break
      }
    }
    if {!$matched} { fail "unparsed line in '$heading': $line" }
  }
  foreach {name pattern} $patterns {
    if {![dict exists $values $name]} {
      fail "'$heading' has no $name line"
      dict set values $name ""
    }
  }
  return $values
}

set number {(-?[0-9]+(?:\.[0-9]+)?(?:e[-+]?[0-9]+)?)}

# the slow and the fast corner, each on its own cell libraries
foreach {corner speed} {WC SS BC FF} {
  if {$corner ni $::env(CORNERS)} {
    fail "corner $corner is not timed"
    continue
  }
  set cell_libraries [lsearch -all -inline $::env(${corner}_LIB_FILES) *asap7sc7p5t_*]
  if {[llength $cell_libraries] == 0 || [lsearch -not $cell_libraries *_${speed}_*] >= 0} {
    fail "the cell libraries of $corner are not all $speed"
  }
}

# design size, from the flow's metrics of the final step
set metrics [read_report LOG_DIR 6_report.json]
foreach {key label} {finish__design__instance__count__stdcell "standard cells"
  finish__design__instance__count__macros macros} {
  if {[regexp "\"$key\": *(\[0-9\]+)" $metrics -> count]} {
    figure "$label: $count"
  } else {
    fail "6_report.json has no $key"
  }
}

# global route: the last congestion report of the step has no overflow
set global_log [read_report LOG_DIR 5_1_grt.log]
set totals [regexp -all -inline -line \
  {^Total +[0-9]+ +[0-9]+ +[0-9.]+% +[0-9]+ */ *[0-9]+ */ *([0-9]+)$} $global_log]
set nets [regexp -all -inline {Routed nets: ([0-9]+)} $global_log]
if {[llength $totals] == 0 || [llength $nets] == 0} {
  fail "5_1_grt.log has no congestion total or no routed net count"
} else {
  set overflow [lindex $totals end]
  figure "global route: [lindex $nets end] nets, overflow $overflow"
  if {$overflow != 0} { fail "global route overflow $overflow" }
}

# detailed route: the router's count after its last iteration and its DRC report
set detail_log [read_report LOG_DIR 5_2_route.log]
set counts [regexp -all -inline {Number of violations = ([0-9]+)} $detail_log]
if {[llength $counts] == 0} {
  fail "5_2_route.log has no violation count"
} else {
  set violations [lindex $counts end]
  figure "router DRC violations: $violations"
  if {$violations != 0} { fail "router DRC violations $violations" }
}
if {[file exists $::env(REPORTS_DIR)/5_route_drc.rpt]} {
  set drc_report [read_report REPORTS_DIR 5_route_drc.rpt]
  set drc_entries [regexp -all {violation type:} $drc_report]
  figure "router DRC report entries: $drc_entries"
  if {$drc_entries != 0} { fail "5_route_drc.rpt lists $drc_entries violations" }
  if {$drc_entries == 0 && [string trim $drc_report] ne ""} {
    fail "5_route_drc.rpt has text but no violation entry"
  }
} else {
  fail "5_route_drc.rpt is missing"
}

# the routed database, with the parasitics the flow extracted
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
if {![file readable $::env(RESULTS_DIR)/6_final.spef]} {
  fail "6_final.spef is missing"
} else {
  read_spef $::env(RESULTS_DIR)/6_final.spef
}
set_propagated_clock [all_clocks]

# The layout must be newer than every file the flow read. The flow remakes it after a change to the
# netlist sources or the constraints, but not after one to the configuration or its Tcl hooks, so a
# layout older than those must be removed and made again.
set layout_time [file mtime $::env(RESULTS_DIR)/6_final.odb]
set flow_inputs [list $::env(DESIGN_CONFIG) $::env(SDC_FILE) {*}$::env(VERILOG_FILES)]
set hold_clock_file [file join [file dirname $::env(SDC_FILE)] hold_clock.tcl]
if {[file exists $hold_clock_file]} { lappend flow_inputs $hold_clock_file }
foreach name {PRE_CTS_TCL PRE_GLOBAL_ROUTE_TCL MACRO_PLACEMENT_TCL IO_CONSTRAINTS \
  LAYER_PARASITICS_FILE} {
  if {[info exists ::env($name)] && $::env($name) ne ""} { lappend flow_inputs $::env($name) }
}
set newer [lmap path $flow_inputs {
  expr {[file mtime $path] > $layout_time ? [file tail $path] : [continue]}
}]
if {[llength $newer] != 0} {
  fail "[llength $newer] files that the flow read are newer than 6_final.odb, among them\
    [lindex $newer 0]"
}

# every driver of a net with a load has its parasitics from the SPEF
sta::redirect_string_begin
report_parasitic_annotation -report_unannotated
set annotation [sta::redirect_string_end]
set headings 0
set unannotated 0
foreach line [split $annotation "\n"] {
  if {[regexp {^Found [0-9]+ (partially )?unannotated drivers\.$} $line]} {
    incr headings
  } elseif {[regexp {^ +(\S+)$} $line -> name]} {
    set block [ord::get_db_block]
    set terminal [$block findBTerm $name]
    if {$terminal eq "NULL"} { set terminal [$block findITerm $name] }
    set net [expr {$terminal eq "NULL" ? "NULL" : [$terminal getNet]}]
    if {$net eq "NULL" || [llength [$net getITerms]] + [llength [$net getBTerms]] >= 2} {
      incr unannotated
    }
  } elseif {[string trim $line] ne ""} {
    fail "unparsed line in the parasitic annotation: $line"
  }
}
figure "drivers without parasitics: $unannotated"
if {$headings != 2} { fail "the parasitic annotation report has $headings of its 2 counts" }
if {$unannotated != 0} { fail "$unannotated drivers of loaded nets have no parasitics" }

# a signal net with two or more pins needs wires
set routed 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} continue
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} continue
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
figure "routed nets: $routed"
figure "unrouted nets: $unrouted"
if {$unrouted != 0 || $routed == 0} { fail "unrouted nets $unrouted of [expr {$routed + $unrouted}]" }

# worst slack and total negative slack of each check at each corner
set worst [dict create]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack \
      -group_path_count 100000 -endpoint_path_count 1 -unique_paths_to_endpoint]
    if {[llength $paths] == 0} {
      fail "$check at $corner: no timed path"
      continue
    }
    set slack [get_property [lindex $paths 0] slack]
    set tns 0.0
    set failing 0

    # an endpoint checked on both i_clk and the hold clock comes twice, its worst path first
    set endpoints [dict create]
    foreach path $paths {
      set endpoint [get_full_name [get_property $path endpoint]]
      if {[dict exists $endpoints $endpoint]} continue
      dict set endpoints $endpoint 1
      set path_slack [get_property $path slack]
      if {$path_slack < 0} {
        set tns [expr {$tns + $path_slack}]
        incr failing
      }
    }
    dict set worst $corner $check $slack
    figure [format "%s %s: worst slack %.1f ps, tns %.1f ps, %d failing of %d endpoints, %s" \
      $corner $check $slack $tns $failing [dict size $endpoints] \
      [get_full_name [get_property [lindex $paths 0] endpoint]]]
    if {$slack < 0} { fail "$check slack at $corner is negative" }

    # the path report must name the corner it was timed at
    set path_report [file join $::env(REPORTS_DIR) pnr_check_${corner}_${check}.rpt]
    report_checks -path_delay $delay -scenes $corner -format full_clock_expanded > $path_report
    if {![regexp -line "^Corner: $corner\$" [read_report REPORTS_DIR [file tail $path_report]]]} {
      fail "the $check path report of $corner does not name its corner"
    }
  }
}

# Clock arrival of the rising edge of i_clk at a pin at one corner, early and late. A pin without
# one fails the check.
proc clock_arrival {pin corner} {
  sta::redirect_string_begin
  report_arrival -scene $corner -digits 2 $pin
  set text [sta::redirect_string_end]
  if {![regexp -line {^\(i_clk \^\) r (-?[0-9.]+):(-?[0-9.]+) f } $text -> early late]} {
    fail "no clock arrival at [get_full_name $pin] at $corner"
    return {}
  }
  return [list $early $late]
}

# the clock arrivals of the pins that have one, as pin, early and late
proc clock_arrivals {pins corner} {
  set arrivals {}
  foreach pin $pins {
    set arrival [clock_arrival $pin $corner]
    if {$arrival ne ""} { lappend arrivals [list $pin {*}$arrival] }
  }
  return $arrivals
}

# the lowest early and the highest late arrival, or none
proc arrival_range {arrivals} {
  set lowest {}
  set highest {}
  foreach arrival $arrivals {
    lassign $arrival pin early late
    if {$lowest eq "" || $early < $lowest} { set lowest $early }
    if {$highest eq "" || $late > $highest} { set highest $late }
  }
  if {$lowest eq ""} { return {} }
  return [list $lowest $highest]
}

# The hold clock must time the port paths alone, so every path it launches starts at an input and
# every path it captures ends at an output. Registers would see it with the port allowance.
proc hold_clock_ports {corner} {
  foreach {side end} {from startpoint to endpoint} {
    set paths [find_timing_paths -path_delay min -scenes $corner -$side [get_clocks i_clk_hold] \
      -group_path_count 100000 -endpoint_path_count 1]
    set registers 0
    foreach path $paths {
      if {![get_property [get_property $path $end] is_port]} { incr registers }
    }
    if {[llength $paths] == 0} {
      fail "no hold path $side the hold clock at $corner"
    } elseif {$registers != 0} {
      fail "$registers hold paths $side the hold clock have a register $end at $corner"
    }
  }
}

# Clock skew against the reference register of the constraints. A port hold check carries the
# skew between the reference and the register that the port meets, so no register may see the
# clock further than that from the reference, early or late. Macros are listed but not held to it.
set skew_allowance [hold_clock::skew_allowance]
set reference [hold_clock::reference]
set registers {}
set macros {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {![hold_clock::on_macro $pin]} { lappend registers $pin }
}
foreach pin [hold_clock::clock_pins] {
  if {[hold_clock::on_macro $pin]} { lappend macros $pin }
}

# the reference pin of the minimum port delays, as written by the flow
set final_sdc [read_report RESULTS_DIR 6_final.sdc]
set named [regexp -all -inline {\-reference_pin \[get_pins \{([^\}]*)\}\]} $final_sdc]
set named [lsort -unique [lmap {match name} $named { set name }]]
if {$reference eq ""} {
  figure "clock skew: no register, the port delays are on i_clk"
  if {[llength $named] != 0} {
    fail "6_final.sdc names a reference pin in a unit without a register"
  }
} else {
  set reference_name [get_full_name $reference]
  if {[llength $named] != 1 || [lindex $named 0] ne $reference_name} {
    fail "6_final.sdc does not name $reference_name as its one reference pin"
  }

  foreach corner $::env(CORNERS) {
    set reference_arrival [clock_arrival $reference $corner]
    if {$reference_arrival eq ""} continue
    lassign $reference_arrival reference_early reference_late
    hold_clock_ports $corner

    # registers: range of arrival and the largest difference from the reference
    set arrivals [clock_arrivals $registers $corner]
    set range [arrival_range $arrivals]
    if {$range eq ""} continue
    lassign $range lowest highest
    set widest 0.0
    set widest_pin $reference_name
    foreach arrival $arrivals {
      lassign $arrival pin early late
      set differences [list [expr {$early - $reference_early}] [expr {$late - $reference_late}]]
      foreach difference $differences {
        if {abs($difference) > abs($widest)} {
          set widest $difference
          set widest_pin [get_full_name $pin]
        }
      }
    }
    figure [format "%s clock latency: reference %.1f to %.1f ps at %s,\
      %d registers %.1f to %.1f ps, largest difference %+.1f ps at %s" $corner $reference_early \
      $reference_late $reference_name [llength $registers] $lowest $highest $widest $widest_pin]
    if {abs($widest) > $skew_allowance} {
      fail [format "register clock skew %+.1f ps at %s exceeds %.0f ps at %s" $widest $widest_pin \
        $skew_allowance $corner]
    }

    # macros: range only, the constraints give them no allowance of their own
    if {[llength $macros] != 0} {
      set range [arrival_range [clock_arrivals $macros $corner]]
      if {$range ne ""} {
        lassign $range lowest highest
        figure [format "%s macro clock latency: %d macro clock pins %.1f to %.1f ps" $corner \
          [llength $macros] $lowest $highest]
      }
    }
  }
}

# clocks of the final constraints: i_clk at 1,876 ps, with the hold clock on the same port in a
# unit with registers
set clock_names {}
foreach command [regexp -all -inline -line {^create_clock .*$} $final_sdc] {
  # a unit without a clock port, such as the crossbar, times its ports on a virtual clock
  if {![regexp {^create_clock -name (\S+) (?:-add )?-period ([0-9.]+) ?(\[get_ports \{i_clk\}\])?$} \
    $command -> name period source]
    || ($source eq "") != ([get_ports -quiet i_clk] eq "")} {
    fail "unparsed clock in 6_final.sdc: $command"
    continue
  }
  lappend clock_names $name
  if {$period != 1876} { fail "clock $name has a period of $period ps, not 1876 ps" }
}
set expected_clocks [expr {$reference eq "" ? "i_clk" : "i_clk i_clk_hold"}]
figure "clocks: [join $clock_names {, }]"
if {[lsort $clock_names] ne $expected_clocks} {
  fail "6_final.sdc defines the clocks '$clock_names', not '$expected_clocks'"
}

# every port but the clock has a minimum and a maximum delay on both edges
set delays [dict create]
set delay_lines [regexp -all -line {^set_(?:input|output)_delay } $final_sdc]
set parsed 0
set delay_pattern {^set_(input|output)_delay -?[0-9.]+ -clock \[get_clocks \{[^\}]*\}\] (.*)}
append delay_pattern {\[get_ports \{([^\}]*)\}\]$}
foreach {match direction flags port} [regexp -all -inline -line $delay_pattern $final_sdc] {
  incr parsed
  set words [split $flags]
  set edges [lmap edge {rise fall} { expr {"-$edge" in $words ? $edge : [continue]} }]
  set limits [lmap limit {min max} { expr {"-$limit" in $words ? $limit : [continue]} }]
  if {$edges eq ""} { set edges {rise fall} }
  if {$limits eq ""} { set limits {min max} }
  foreach edge $edges {
    foreach limit $limits { dict set delays "$direction $port" "$edge $limit" 1 }
  }
}
if {$parsed != $delay_lines} {
  fail "[expr {$delay_lines - $parsed}] port delays of 6_final.sdc do not parse"
}
set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] { lappend clock_ports [get_full_name $source] }
}
set missing {}
set ports 0
foreach {direction objects} [list input [all_inputs] output [all_outputs]] {
  foreach object $objects {
    set port [get_full_name $object]
    if {$direction eq "input" && $port in $clock_ports} continue
    incr ports
    foreach key {{rise min} {fall min} {rise max} {fall max}} {
      if {![dict exists $delays "$direction $port" $key]} {
        lappend missing $port
        break
      }
    }
  }
}
figure "ports with minimum and maximum delays: [expr {$ports - [llength $missing]}] of $ports"
if {[llength $missing] != 0} {
  fail "[llength $missing] ports lack a minimum or maximum delay, among them [lindex $missing 0]"
}

# registers without a clock, endpoints without a check, ports without a delay and cut loops.
# Every register sees both clocks, which the constraints intend, so multiple clocks are not checked.
sta::redirect_string_begin
check_setup -verbose -no_input_delay -no_output_delay -no_clock -unconstrained_endpoints -loops \
  -generated_clocks
set warnings [regexp -all -inline -line {^Warning: .*$} [sta::redirect_string_end]]
figure "timing setup warnings: [llength $warnings]"
foreach warning $warnings { fail "check_setup: $warning" }

# Commands of the final constraints. The only timing exceptions are those of the hold clock: its
# setup checks, its stops at the other clock pins, and its hold checks launched at the reference
# register or captured at its data pins, which i_clk times already.
set reference_outputs {}
set reference_data {}
if {$reference ne ""} {
  foreach pin [get_pins -of_objects [get_cells -of_objects $reference]] {
    set name [get_full_name $pin]
    if {[get_property $pin direction] eq "output"} {
      lappend reference_outputs $name
    } elseif {$name ne $reference_name} {
      lappend reference_data $name
    }
  }
}

# the pins of a -through list, if it holds nothing else, all of them among the allowed
proc through_allowed {through allowed} {
  set pins [lmap {match name} [regexp -all -inline {\[get_pins \{([^\}]*)\}\]} $through] {
    set name
  }]
  regsub -all {\[get_pins \{[^\}]*\}\]} $through {} rest
  if {[llength $pins] == 0 || [string trim [string map {{[list} {} {]} {}} $rest]] ne ""} {
    return 0
  }
  foreach pin $pins {
    if {$pin ni $allowed} { return 0 }
  }
  return 1
}

set exceptions 0
foreach command [split [regsub -all {\\\n\s*} $final_sdc { }] "\n"] {
  if {[string trim $command] eq "" || [string index $command 0] eq "#"} continue
  regexp {^(\S+)} $command -> name
  set form [string map {{[get_clocks {i_clk_hold}]} HOLD_CLOCK} $command]
  switch -- $name {
    current_design - create_clock - set_clock_uncertainty - set_propagated_clock -
    set_input_delay - set_output_delay - set_driving_cell - set_load {}
    set_sense {
      set pattern {^set_sense -type clock -stop_propagation -clock HOLD_CLOCK }
      append pattern {\[get_pins \{[^\}]*\}\]$}
      if {[regexp $pattern $form]} {
        incr exceptions
      } else {
        fail "clock sense in 6_final.sdc: $command"
      }
    }
    set_false_path {
      if {[regexp {^set_false_path -setup -(from|to) HOLD_CLOCK$} $form]
        || ([regexp {^set_false_path -hold -from HOLD_CLOCK -through (.*)$} $form -> through]
          && [through_allowed $through $reference_outputs])
        || ([regexp {^set_false_path -hold -through (.*) -to HOLD_CLOCK$} $form -> through]
          && [through_allowed $through $reference_data])} {
        incr exceptions
      } else {
        fail "timing exception in 6_final.sdc: $command"
      }
    }
    default { fail "unexpected command in 6_final.sdc: $command" }
  }
}
figure "exceptions and clock stops of i_clk_hold: $exceptions"

# the flow's worst slacks, over both corners, must be the worst of the corners timed here
set finish [read_report REPORTS_DIR 6_finish.rpt]
set flow_setup [dict get [parse_section $finish "finish report_worst_slack" \
  [list slack "^worst slack max $number\$"]] slack]
parse_section $finish "finish report_tns" [list tns "^tns max $number\$"]
set flow_hold ""
if {![regexp "\"finish__timing__hold__ws\": *$number" $metrics -> flow_hold]} {
  fail "6_report.json has no finish__timing__hold__ws"
}
foreach {check reported} [list setup $flow_setup hold $flow_hold] {
  set per_corner {}
  foreach corner [dict keys $worst] {
    if {[dict exists $worst $corner $check]} { lappend per_corner [dict get $worst $corner $check] }
  }
  if {$reported eq "" || [llength $per_corner] == 0} continue
  set lowest [tcl::mathfunc::min {*}$per_corner]
  figure [format "flow %s: worst slack %.1f ps over both corners" $check $reported]
  if {abs($reported - $lowest) > 1.0} {
    fail [format "the flow's %s slack %.1f ps is not the worst corner's %.1f ps" \
      $check $reported $lowest]
  }
}
set setup_count [parse_section $finish "finish setup_violation_count" \
  [list count {^setup violation count ([0-9]+)$}]]
set hold_count [parse_section $finish "finish hold_violation_count" \
  [list count {^hold violation count ([0-9]+)$}]]
figure "flow violating endpoints: setup [dict get $setup_count count],\
  hold [dict get $hold_count count]"
if {[dict get $setup_count count] ne "0" || [dict get $hold_count count] ne "0"} {
  fail "the finish report counts violating endpoints"
}

if {$failures == 0} {
  figure "result: pass"
} else {
  figure "result: fail ($failures)"
}
close $summary
exit [expr {$failures != 0}]
