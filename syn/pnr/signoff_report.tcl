set report_file $::env(REPORTS_DIR)/pac_signoff.rpt
set out [open $report_file w]
set failing_limit 50

# CORNERS
# Slacks are in library time units, picoseconds on ASAP7.
puts $out "section corners"
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set ends [find_timing_paths -scenes $corner -path_delay $delay -group_path_count 1 -sort_by_slack]
    if {[llength $ends] == 0} {
      puts $out "corner $corner $check none"
    } else {
      puts $out [format "corner %s %s %.1f" $corner $check [get_property [lindex $ends 0] slack]]
    }
  }
}

# FAILING PATHS
puts $out "section failing"
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set ends [find_timing_paths -scenes $corner -path_delay $delay -slack_max 0 \
      -group_path_count $failing_limit -endpoint_path_count 1 -sort_by_slack]
    foreach end $ends {
      set slack [get_property $end slack]
      if {$slack >= 0} continue
      puts $out [format "path %s %s %.1f %s %s" $corner $check $slack \
        [get_full_name [get_property $end startpoint]] [get_full_name [get_property $end endpoint]]]
    }
  }
}

# CONSTRAINT GAPS
# Every line that the constraint check prints is a gap: an unclocked register,
# an untimed endpoint, a port without a delay or a loop.
with_output_to_variable gap_text {
  check_setup -no_clock -unconstrained_endpoints -loops -no_input_delay -no_output_delay
}
set gaps [lsearch -all -inline -not [split $gap_text "\n"] {}]
puts $out "section checks"
puts $out "constraint_gaps [llength $gaps]"
foreach gap [lrange $gaps 0 19] {
  puts $out "gap [string map {" " _} [string trim $gap]]"
}

# ROUTING
# A signal net with two or more pins and no wire is open.
set block [ord::get_db_block]
set signal_nets 0
set unrouted {}
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} continue
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} continue
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}
puts $out "section routing"
puts $out "nets $signal_nets"
puts $out "unrouted [llength $unrouted]"
foreach name [lrange $unrouted 0 49] {
  puts $out "open $name"
}
puts $out "routed_check [design_is_routed]"

# CELLS AND AREA
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[is_physical_only_master $master]} continue
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set die [$block getDieArea]
puts $out "section cells"
puts $out "cells $cells"
puts $out [format "cell_area %.1f" $cell_area]
puts $out "macros $macros"
puts $out [format "macro_area %.1f" $macro_area]
puts $out [format "die %.2f %.2f" [expr {double([$die dx]) / $dbu}] [expr {double([$die dy]) / $dbu}]]
puts $out "section end"
close $out
