# Clock insertion delay after CTS with placement parasitics. The smallest register leaf of clk at WC
# bounds the source latency of a unit's inputs (PNR_IO_LATENCY in syn/pnr.mk).
source $::env(SCRIPTS_DIR)/load.tcl
load_design 4_1_cts.odb 4_cts.sdc
set tree_clocks {}
foreach clock [get_clocks -quiet {clk pclk}] {
  if {![get_property $clock is_virtual]} {
    lappend tree_clocks $clock
  }
}
set_propagated_clock $tree_clocks
estimate_parasitics -placement

# REGISTER LEAVES
# One line per clock, because the smallest pclk leaf sets the source latency of the APB inputs
# (pclk_latency in syn/constraint.sdc)
foreach clock $tree_clocks {
  set name [get_name $clock]
  set count 0
  foreach pin [get_pins -hierarchical */CLK] {
    if {[lsearch -exact [get_full_name [get_property $pin clocks]] $name] < 0} {
      continue
    }
    set arrival [get_property $pin arrival_max_rise]
    if {$arrival eq ""} {
      continue
    }
    if {$count == 0 || $arrival < $low} {
      set low $arrival
      set low_pin [get_full_name $pin]
    }
    if {$count == 0 || $arrival > $high} {
      set high $arrival
    }
    incr count
  }
  if {$count == 0} {
    error "no register clock pin of $name has a clock arrival"
  }
  puts [format "register leaves of %s %d, insertion %.1f to %.1f ps, smallest at %s" $name $count \
    $low $high $low_pin]
}

# EVERY LEAF, MACROS INCLUDED
foreach scene {WC BC} {
  puts "corner $scene"
  report_clock_latency -clocks $tree_clocks -scenes $scene -digits 1
}
