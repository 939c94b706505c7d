source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Reset ports are false paths here only, because their nets have no buffer tree before placement
foreach name {rst presetn} {
  set port [get_ports -quiet $name]
  if {[llength $port]} {
    set_false_path -from $port
  }
}

set report_file $::env(ABD_SYN_REPORT)
set unit $::env(ABD_SYN_UNIT)
set block [ord::get_db_block]
set class_depth 500

# Worst slack and pins of each path class among the worst endpoints. Path ends do not outlive
# the next search, so only the slack and the pins are kept.
proc worst_by_class {depth} {
  set worst [dict create]
  foreach path [find_timing_paths -path_delay max -corner WC -group_path_count $depth \
      -endpoint_path_count 1 -sort_by_slack] {
    set start [get_property $path startpoint]
    set end [get_property $path endpoint]
    set from [expr {[get_property $start is_port] ? "input" : "register"}]
    set to [expr {[get_property $end is_port] ? "output" : "register"}]
    if {![dict exists $worst "$from to $to"]} {
      dict set worst "$from to $to" [list [get_property $path slack] $start $end]
    }
  }
  return $worst
}

# DESIGN AND CELLS
set standard_cells 0
set macros 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    incr macros
  } else {
    incr standard_cells
  }
}

set report [open $report_file w]
if {$unit eq ""} {
  puts $report "design      $::env(DESIGN_NAME) (full chip)"
} else {
  puts $report "design      $::env(DESIGN_NAME) (unit $unit)"
}
puts $report [format "corner      WC, clk period %.0f ps" [get_property [get_clocks clk] period]]
puts $report "stage       synthesized netlist before placement, reset ports untimed"
puts $report "cells       [expr {$standard_cells + $macros}] ($standard_cells standard cells, $macros RAM macros)"

# SETUP SUMMARY
puts $report [format "worst setup slack %.1f ps" [sta::worst_slack -max -corner WC]]
puts $report [format "total negative slack %.1f ps" [sta::total_negative_slack -max -corner WC]]
puts $report "failing endpoints [sta::endpoint_violation_count max]"
puts $report ""

# WORST PATHS
set paths [find_timing_paths -path_delay max -corner WC -group_path_count 10 \
  -endpoint_path_count 1 -sort_by_slack]
set index 0
foreach path $paths {
  incr index
  set points [get_property $path points]
  puts $report [format "path %d  slack %.1f ps  %d stages  %s -> %s" $index \
    [get_property $path slack] [expr {[llength $points] / 2}] \
    [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]]]
}
puts $report ""
puts $report "constraint check"
close $report

# check_setup prints nothing when every endpoint is constrained and every port has its delays
set size [file size $report_file]
check_setup -verbose >> $report_file
if {[file size $report_file] == $size} {
  set report [open $report_file a]
  puts $report "  clean (no unconstrained endpoint, missing port delay or combinational loop)"
  close $report
}

report_checks -path_delay max -corner WC -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 >> $report_file

# PATH CLASSES
# Port paths come from the constraints as given. Register paths are found once the inputs are
# false paths, because the port budgets would otherwise hide them.
set classes [worst_by_class $class_depth]
set_false_path -from [all_inputs]
set classes [dict merge $classes [dict filter [worst_by_class $class_depth] key "register to *"]]

set report [open $report_file a]
puts $report ""
puts $report "path classes"
foreach class {"input to register" "input to output" "register to register" "register to output"} {
  if {[dict exists $classes $class]} {
    set slack [format "%.1f ps" [lindex [dict get $classes $class] 0]]
  } else {
    set slack "none among the $class_depth worst endpoints"
  }
  puts $report [format "  %-22s%s" $class $slack]
}
close $report

if {[dict exists $classes "register to register"]} {
  lassign [dict get $classes "register to register"] slack start end
  report_checks -path_delay max -corner WC -from $start -to $end -fields {fanout cap slew} \
    -digits 1 >> $report_file
}
