# Full-chip timing at the top: the glue netlist of abd_ctp with every unit as the Liberty model that
# its own timing run wrote (make synth). Runs in OpenSTA, because the models have no LEF.
set report_file $::env(ABD_SYN_REPORT)
set units $::env(ABD_SYN_UNITS)
set build $::env(ABD_SYN_BUILD)
set class_depth 500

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

# Figures of a unit's own run, from its report
proc unit_figure {unit pattern} {
  set channel [open $::build/$unit/timing.rpt]
  set text [read $channel]
  close $channel
  if {![regexp -line $pattern $text match value]} {
    error "no match for '$pattern' in the report of $unit"
  }
  return $value
}

set report [open $report_file w]
puts $report "design      abd_ctp (full chip, every unit as the model of its own run)"
puts $report [format "corner      WC, clk period %.0f ps" [get_property [get_clocks clk] period]]
puts $report "stage       synthesized netlists before placement, reset ports untimed"
set cells 0
set macros 0
foreach unit $units {
  incr cells [unit_figure $unit {^cells\s+(\d+)}]
  incr macros [unit_figure $unit {^cells\s+\d+ \(\d+ standard cells, (\d+) RAM macros\)}]
}
puts $report "cells       [expr {$cells + $glue}] ([expr {$cells + $glue - $macros}] standard cells,\
  $macros RAM macros; $glue of them in the top)"

# SETUP SUMMARY
# The worst figure of the chip is the worst of the top's own paths and of every unit's run
set top_slack [sta::worst_slack -max]
set worst $top_slack
set violations [sta::endpoint_violation_count max]
foreach unit $units {
  set worst [expr {min($worst, [unit_figure $unit {^worst setup slack (\S+) ps}])}]
  incr violations [unit_figure $unit {^failing endpoints (\d+)}]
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
  puts $report [format "  %-6s %10d %7d %11.1f ps %10d %12s %10.1f GB" $unit \
    [unit_figure $unit {^cells\s+(\d+)}] \
    [unit_figure $unit {^cells\s+\d+ \(\d+ standard cells, (\d+) RAM macros\)}] \
    [unit_figure $unit {^worst setup slack (\S+) ps}] \
    [unit_figure $unit {^failing endpoints (\d+)}] $time \
    [unit_figure $unit {^sta peak memory (\S+) GB}]]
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

# Each class has its own search, as in the unit runs. A path that starts or ends at a unit starts
# at its clock pin or ends at one of its input pins.
proc worst_by_class {depth args} {
  set worst [dict create]
  foreach path [find_timing_paths -path_delay max -group_path_count $depth -endpoint_path_count 1 \
      -sort_by_slack {*}$args] {
    set start [get_property $path startpoint]
    set end [get_property $path endpoint]
    set from [expr {[get_property $start is_port] ? "input" : "unit"}]
    set to [expr {[get_property $end is_port] ? "output" : "unit"}]
    if {![dict exists $worst "$from to $to"]} {
      dict set worst "$from to $to" [format "%.1f ps  %s -> %s" [get_property $path slack] \
        [get_full_name $start] [get_full_name $end]]
    }
  }
  return $worst
}
puts $report "constraint check"
close $report
set size [file size $report_file]
check_setup -verbose >> $report_file
if {[file size $report_file] == $size} {
  set report [open $report_file a]
  puts $report "  clean (no unconstrained endpoint, missing port delay or combinational loop)"
  close $report
}
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 -fields {fanout cap slew} \
  -digits 1 >> $report_file

set classes [dict filter [worst_by_class $class_depth -from [all_inputs -no_clocks]] key "input to *"]
set classes [dict merge $classes [dict filter [worst_by_class $class_depth -to [all_outputs]] key \
  "unit to output"]]
set_false_path -from [all_inputs]
set classes [dict merge $classes [dict filter [worst_by_class $class_depth] key "unit to unit"]]
set report [open $report_file a]
puts $report ""
puts $report "path classes"
foreach class {"input to unit" "input to output" "unit to unit" "unit to output"} {
  if {[dict exists $classes $class]} {
    puts $report [format "  %-18s%s" $class [dict get $classes $class]]
  } else {
    puts $report [format "  %-18s%s" $class "none among the $class_depth worst endpoints of its search"]
  }
}
close $report

set channel [open /proc/self/status]
regexp {VmHWM:\s*(\d+)} [read $channel] match peak
close $channel
set report [open $report_file a]
puts $report ""
puts $report [format "sta peak memory %.1f GB" [expr {$peak / 1048576.0}]]
close $report
