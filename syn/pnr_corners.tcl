# Figures of a finished layout at each corner, from the routed block and its extracted parasitics.
# Written to ABD_PNR_REPORT, one "name value" line each, read by syn/pnr_report.py.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set block [ord::get_db_block]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master getType] eq "CORE"} {
    incr cells
  } else {
    continue
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight]}]
}
set dbu [$block getDbUnitsPerMicron]
set area [expr {$area / $dbu / $dbu}]

# UNROUTED NETS
# A signal net with two or more pins and no wire is unrouted
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL" && [$net getSigType] ne "CLOCK"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

proc worst {delay scene} {
  set paths [find_timing_paths -path_delay $delay -scenes $scene -group_path_count 1 \
    -endpoint_path_count 1 -sort_by_slack]
  if {[llength $paths] == 0} {
    return none
  }
  return [format %.1f [get_property [lindex $paths 0] slack]]
}

# CLOCK CROSSINGS
# Worst slack against the crossing bound of syn/constraint.sdc in each direction, in a block that
# holds both ends of the crossings
proc crossing {from to scene} {
  set paths [find_timing_paths -path_delay max -scenes $scene -from [get_clocks $from] \
    -to [get_clocks $to] -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
  if {[llength $paths] == 0} {
    return none
  }
  set path [lindex $paths 0]
  return [format "%.1f %s %s" [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}

set crossings {}
if {[llength [get_ports -quiet pclk]] && [llength [get_ports -quiet clk]]} {
  foreach scene $::env(CORNERS) {
    lappend crossings "crossing_pclk_clk_$scene [crossing pclk clk $scene]"
    lappend crossings "crossing_clk_pclk_$scene [crossing clk pclk $scene]"
  }
}

set report [open $::env(ABD_PNR_REPORT) w]
puts $report "design $::env(DESIGN_NAME)"
puts $report "cells $cells"
puts $report "macros $macros"
puts $report [format "area %.1f" $area]
puts $report "unrouted $unrouted"
foreach scene $::env(CORNERS) {
  puts $report "setup_$scene [worst max $scene]"
  puts $report "hold_$scene [worst min $scene]"
}
foreach line $crossings {
  puts $report $line
}
close $report
