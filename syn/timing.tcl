source $::env(SCRIPTS_DIR)/load.tcl
source [file dirname [info script]]/timing_common.tcl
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

proc report_class {report_file classes class} {
  if {[dict exists $classes $class]} {
    lassign [dict get $classes $class] slack start end
    set report [open $report_file a]
    puts $report ""
    puts $report "worst $class path"
    close $report
    report_checks -path_delay max -corner WC -from $start -to $end -fields {fanout cap slew} \
      -digits 1 >> $report_file
  }
}

# DESIGN AND CELLS
# Counts come from the synthesis statistics, because a Tcl loop over millions of database objects
# takes more memory than the timing itself. The linked netlist must hold exactly as many.
proc stat_counts {file} {
  set channel [open $file]
  set text [read $channel]
  close $channel
  # A hierarchical run ends with the totals of the whole hierarchy
  set section [string first "=== design hierarchy ===" $text]
  if {$section >= 0} {
    set text [string range $text $section end]
    regexp -line {^\s+(\d+)\s+\S+\s+\S+$} $text match cells
  } else {
    regexp -line {^\s+(\d+)\s+\S+\s+cells$} $text match cells
  }
  set macros 0
  foreach {match count} [regexp -all -inline -line {^\s+(\d+)\s+\S+\s+fake\w+$} $text] {
    incr macros $count
  }
  return [list $cells $macros]
}

lassign [stat_counts $::env(REPORTS_DIR)/synth_stat.txt] cells macros
set standard_cells [expr {$cells - $macros}]
set linked [sta::network_leaf_instance_count]
if {$linked != $cells} {
  error "the linked netlist holds $linked instances, the synthesis statistics $cells"
}

# NETS OVER 64 LOADS
# abc buffers a net only inside its own kept module, so a net whose loads sit in other kept
# modules keeps a single driver. Such nets are listed before repair_design resizes their drivers.
# The kept module of a cell is its hierarchical name without the cell, and the top counts as one.
proc kept_module {name} {
  set parts [split $name /]
  return [join [lrange $parts 0 end-2] /]
}

proc fanout_lines {fanout_limit listed} {
  set check_file [file rootname $::report_file].fanout
  set_max_fanout $fanout_limit [current_design]
  report_check_types -max_fanout -violators -no_line_splits > $check_file
  set channel [open $check_file]
  set text [read $channel]
  close $channel
  file delete $check_file
  set rows {}
  set crossing 0
  foreach {match name} [regexp -all -inline -line {^(\S+)\s+\S+\s+\S+\s+\S+ \(VIOLATED\)$} $text] {
    set driver [get_pins -quiet $name]
    if {[llength $driver]} {
      set instance [get_cells -of_objects $driver]
      if {[get_property $instance is_macro]} {
        set kind macro
      } elseif {[llength [get_pins -quiet -of_objects $instance -filter is_register_clock]]} {
        set kind register
      } else {
        set kind logic
      }
      set home [kept_module $name]
    } else {
      set kind "input port"
      set home ""
    }
    # A port's net carries the port's name
    set net [expr {$kind eq "input port" ? [get_nets $name] : [get_nets -of_objects $driver]}]
    set modules [dict create]
    set loads 0
    foreach pin [get_pins -quiet -of_objects $net -filter "direction == input"] {
      dict set modules [kept_module [get_full_name $pin]] 1
      incr loads
    }
    foreach port [get_ports -quiet -of_objects $net -filter "direction == output"] {
      dict set modules "" 1
      incr loads
    }
    set kept [dict size $modules]
    set crosses [expr {$kept > 1 || ![dict exists $modules $home]}]
    incr crossing $crosses
    lappend rows [list $loads $kept $kind [expr {$crosses ? "yes" : "no"}] $name]
  }
  # The limit only finds the nets, so it is lifted again before repair_design sees it
  set_max_fanout 1e9 [current_design]

  set lines [list "nets over $fanout_limit loads"]
  lappend lines "  [llength $rows] nets, $crossing with loads outside the driver's kept module"
  lappend lines [format "  %7s %6s %-10s %-8s %s" loads kept driver crosses "driver pin"]
  set rows [lsort -integer -decreasing -index 0 [lsort -dictionary -index 4 $rows]]
  foreach row [lrange $rows 0 [expr {$listed - 1}]] {
    lappend lines [format "  %7d %6d %-10s %-8s %s" {*}$row]
  }
  if {$rows eq ""} {
    lappend lines "  none"
  }
  return $lines
}

set fanout_report [fanout_lines 64 50]
puts [join $fanout_report \n]

# REPAIR
# Before placement no net has a buffer tree, and abc cannot buffer a net whose loads sit in other
# kept modules. The nets are repaired for slew, capacitance and fanout as the flow does after
# placement, and the slack before the repair is kept for the report.
# ABD_SYN_REPAIR=0 leaves the repair out, and the figures below are then those of the unrepaired
# netlist.
set unrepaired [sta::worst_slack -max -corner WC]
set repair [expr {![info exists ::env(ABD_SYN_REPAIR)] || $::env(ABD_SYN_REPAIR) ne "0"}]
if {$repair} {
  repair_design
  set buffers [expr {[sta::network_leaf_instance_count] - $linked}]
}

set report [open $report_file w]
puts $report "design      $::env(DESIGN_NAME) (unit $unit)"
puts $report [format "corner      WC, clk period %.0f ps" [get_property [get_clocks clk] period]]
puts $report "stage       synthesized netlist before placement, reset ports untimed"
puts $report "cells       [expr {$standard_cells + $macros}] ($standard_cells standard cells, $macros RAM macros)"
puts $report [format "unrepaired worst setup slack %.1f ps" $unrepaired]
if {$repair} {
  puts $report "repair      repair_design inserted $buffers buffers and resized drivers, every figure below after it"
} else {
  puts $report "repair      none (ABD_SYN_REPAIR=0), every figure below on the unrepaired netlist"
}

# SETUP SUMMARY
puts $report [format "worst setup slack %.1f ps" [sta::worst_slack -max -corner WC]]
puts $report [format "total negative slack %.1f ps" [sta::total_negative_slack -max -corner WC]]
set violations [sta::endpoint_violation_count max]
puts $report "failing endpoints $violations"

# CLOCK CROSSINGS
# Worst slack against the crossing bound of syn/constraint.sdc in each direction, where the design
# holds both ends of the crossings
if {[llength [get_ports -quiet pclk]] && [llength [get_ports -quiet clk]]} {
  puts $report ""
  puts $report "clock crossings"
  foreach {from to} {pclk clk clk pclk} {
    set paths [find_timing_paths -path_delay max -corner WC -from [get_clocks $from] \
      -to [get_clocks $to] -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
    if {[llength $paths]} {
      set path [lindex $paths 0]
      puts $report [format "  %-5s to %-5s %.1f ps  %s -> %s" $from $to [get_property $path slack] \
        [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
    } else {
      puts $report [format "  %-5s to %-5s no path" $from $to]
    }
  }
}
puts $report ""
puts $report [join $fanout_report \n]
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
close $report
report_constraint_check $report_file

report_checks -path_delay max -corner WC -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 >> $report_file

# PATH CLASSES
# Each class has its own search, because failing paths of one class can fill the worst endpoints
# of the design. Port paths come from the constraints as given. Register paths are found once the
# inputs are false paths, because the port budgets would otherwise hide them.
set from_input [worst_by_class $class_depth register -corner WC -from [all_inputs -no_clocks]]
set classes [dict filter $from_input key "input to *"]
set to_output [worst_by_class $class_depth register -corner WC -to [all_outputs]]
set classes [dict merge $classes [dict filter $to_output key "register to output"]]
report_class $report_file $classes "input to register"
report_class $report_file $classes "input to output"
set_false_path -from [all_inputs]
set registers [worst_by_class $class_depth register -corner WC]
set classes [dict merge $classes [dict filter $registers key "register to register"]]

report_path_classes $report_file $classes \
  {"input to register" "input to output" "register to register" "register to output"} $class_depth

report_class $report_file $classes "register to register"
report_class $report_file $classes "register to output"

report_peak_memory $report_file

# UNIT MODEL
# The full chip is timed at the top with every unit replaced by a Liberty model of its boundary,
# because its flat netlist takes nearly all of the machine's memory and repair_design does not end
# on it. The model is written with the clocks at zero latency, so that its arcs start and end at
# the unit's clock pin, where the top adds the same insertion delay as here. The inputs are timed
# again for it, and reset stays a false path as above.
if {[info exists ::env(ABD_SYN_MODEL)] && $::env(ABD_SYN_MODEL) ne ""} {
  unset_path_exceptions -from [all_inputs]
  foreach name {rst presetn} {
    set port [get_ports -quiet $name]
    if {[llength $port]} {
      set_false_path -from $port
    }
  }
  foreach clock [all_clocks] {
    if {![get_property $clock is_virtual]} {
      set_clock_latency 0 $clock
    }
  }
  write_timing_model -library_name $::env(DESIGN_NAME)_model \
    -cell_name $::env(DESIGN_NAME) $::env(ABD_SYN_MODEL)
}
