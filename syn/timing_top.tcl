# Full-chip timing at the top: the glue netlist of abd_ctp with every unit as the Liberty model that
# its own timing run wrote (make synth). Runs in OpenSTA, because the models have no LEF.
set report_file $::env(ABD_SYN_REPORT)
set units $::env(ABD_SYN_UNITS)
set build $::env(ABD_SYN_BUILD)
set class_depth 500
source [file dirname [info script]]/timing_common.tcl

foreach library $::env(ABD_TOP_LIBS) {
  read_liberty $library
}
foreach unit $units {
  read_liberty $build/$unit/model.lib
}
read_verilog $::env(ABD_TOP_NETLIST)
link_design abd_ctp
read_sdc $::env(ABD_TOP_SDC)

# Reset ports are false paths, as in every unit run
foreach name {rst presetn} {
  set port [get_ports -quiet $name]
  if {[llength $port]} {
    set_false_path -from $port
  }
}

# DESIGN AND CELLS
# Every unit must be linked to its model, and the top holds the glue cells beside them
set models 0
set glue 0
foreach instance [get_cells *] {
  set cell [get_property [get_lib_cells -of_objects $instance] name]
  if {[lsearch -exact $units [string range $cell 4 end]] >= 0 && [string match abd_* $cell]} {
    incr models
  } else {
    incr glue
  }
}
if {$models != [llength $units]} {
  error "the top links $models unit models, expected [llength $units]"
}

# Figures of each unit's own run, read once from its report
set figures [dict create]
foreach unit $units {
  set channel [open $build/$unit/timing.rpt]
  set text [read $channel]
  close $channel
  foreach {name pattern} {
    cells {^cells\s+(\d+)}
    macros {^cells\s+\d+ \(\d+ standard cells, (\d+) RAM macros\)}
    slack {^worst setup slack (\S+) ps}
    failing {^failing endpoints (\d+)}
    memory {^sta peak memory (\S+) GB}
  } {
    if {![regexp -line $pattern $text match value]} {
      error "no match for '$pattern' in the report of $unit"
    }
    dict set figures $unit $name $value
  }
}

set report [open $report_file w]
puts $report "design      abd_ctp (full chip, every unit as the model of its own run)"
puts $report [format "corner      WC, clk period %.0f ps" [get_property [get_clocks clk] period]]
puts $report "stage       synthesized netlists before placement, reset ports untimed"
set cells 0
set macros 0
foreach unit $units {
  incr cells [dict get $figures $unit cells]
  incr macros [dict get $figures $unit macros]
}
puts $report "cells       [expr {$cells + $glue}] ([expr {$cells + $glue - $macros}] standard cells,\
  $macros RAM macros; $glue of them in the top)"

# SETUP SUMMARY
# The worst figure of the chip is the worst of the top's own paths and of every unit's run
set top_slack [sta::worst_slack -max]
set worst $top_slack
set violations [sta::endpoint_violation_count max]
foreach unit $units {
  set worst [expr {min($worst, [dict get $figures $unit slack])}]
  incr violations [dict get $figures $unit failing]
}
puts $report [format "worst setup slack %.1f ps" $worst]
puts $report "failing endpoints $violations"
puts $report ""

puts $report "unit cells"
puts $report [format "  %-6s %10s %7s %14s %10s %12s %13s" unit cells macros "setup slack" failing \
  "synth time" "sta memory"]
foreach unit $units {
  set usage_file $build/$unit/synth.usage
  if {[file exists $usage_file]} {
    set channel [open $usage_file]
    lassign [read $channel] seconds peak
    close $channel
    set time [format "%d min" [expr {($seconds + 30) / 60}]]
  } else {
    set time unknown
  }
  set unit_figures [dict get $figures $unit]
  puts $report [format "  %-6s %10d %7d %11.1f ps %10d %12s %10.1f GB" $unit \
    [dict get $unit_figures cells] [dict get $unit_figures macros] [dict get $unit_figures slack] \
    [dict get $unit_figures failing] $time [dict get $unit_figures memory]]
}
puts $report ""

# TOP PATHS
# The paths between units and from and to the chip ports, through the models' boundary arcs
puts $report [format "top worst setup slack %.1f ps" $top_slack]
puts $report "top failing endpoints [sta::endpoint_violation_count max]"
set paths [find_timing_paths -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -sort_by_slack]
set index 0
foreach path $paths {
  incr index
  puts $report [format "path %d  slack %.1f ps  %s -> %s" $index [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}
puts $report ""

close $report
report_constraint_check $report_file
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 -fields {fanout cap slew} \
  -digits 1 >> $report_file

# PATH CLASSES
# Each class has its own search, as in the unit runs. A path that starts or ends at a unit starts
# at its clock pin or ends at one of its input pins.
set from_input [worst_by_class $class_depth unit -from [all_inputs -no_clocks]]
set classes [dict filter $from_input key "input to *"]
set to_output [worst_by_class $class_depth unit -to [all_outputs]]
set classes [dict merge $classes [dict filter $to_output key "unit to output"]]
set_false_path -from [all_inputs]
set units_only [worst_by_class $class_depth unit]
set classes [dict merge $classes [dict filter $units_only key "unit to unit"]]
report_path_classes $report_file $classes \
  {"input to unit" "input to output" "unit to unit" "unit to output"} $class_depth
report_peak_memory $report_file
