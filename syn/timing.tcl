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
set report [open $report_file w]
set unit $::env(ABD_SYN_UNIT)
set block [ord::get_db_block]

# Paths are classed from the unfiltered list, because -from filters on every register are slow
proc path_class {path} {
  set from [expr {[get_property [get_property $path startpoint] is_port] ? "input" : "register"}]
  set to [expr {[get_property [get_property $path endpoint] is_port] ? "output" : "register"}]
  return "$from to $to"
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

if {$unit eq ""} {
  puts $report "design      $::env(DESIGN_NAME) (full chip)"
} else {
  puts $report "design      $::env(DESIGN_NAME) (unit $unit)"
}
puts $report [format "corner      WC, clk period %.0f ps" [get_property [get_clocks clk] period]]
puts $report "stage       synthesized netlist before placement, reset ports untimed"
puts $report "cells       [expr {$standard_cells + $macros}] ($standard_cells standard cells, $macros RAM macros)"

# SETUP SUMMARY
set class_depth 500
set class_paths [find_timing_paths -path_delay max -corner WC -group_path_count $class_depth \
  -endpoint_path_count 1 -sort_by_slack]
# Path ends do not outlive the next search, so keep the slack and the pins only
set worst_by_class [dict create]
foreach path $class_paths {
  set class [path_class $path]
  if {![dict exists $worst_by_class $class]} {
    dict set worst_by_class $class [list [get_property $path slack] \
      [get_property $path startpoint] [get_property $path endpoint]]
  }
}

puts $report [format "worst setup slack %.1f ps" [sta::worst_slack -max -corner WC]]
puts $report [format "total negative slack %.1f ps" [sta::total_negative_slack -max -corner WC]]
puts $report "failing endpoints [sta::endpoint_violation_count max]"
foreach class {"input to register" "register to register" "register to output" "input to output"} {
  if {[dict exists $worst_by_class $class]} {
    set slack [format "%.1f ps" [lindex [dict get $worst_by_class $class] 0]]
  } else {
    set slack "not among the $class_depth worst endpoints"
  }
  puts $report [format "  %-22s%s" $class $slack]
}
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

# Stage delays of the ten paths, then of the worst path between registers
report_checks -path_delay max -corner WC -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 >> $report_file
if {[dict exists $worst_by_class "register to register"]} {
  lassign [dict get $worst_by_class "register to register"] slack start end
  report_checks -path_delay max -corner WC -from $start -to $end -fields {fanout cap slew} \
    -digits 1 >> $report_file
}
