# Clock insertion delay after CTS with placement parasitics. The smallest register leaf at WC bounds
# the source latency of a unit's inputs (PNR_IO_LATENCY in syn/pnr.mk).
source $::env(SCRIPTS_DIR)/load.tcl
load_design 4_1_cts.odb 4_cts.sdc
set_propagated_clock [get_clocks clk]
estimate_parasitics -placement

# REGISTER LEAVES
set count 0
foreach pin [get_pins -hierarchical */CLK] {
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
  error "no register clock pin has a clock arrival"
}
puts [format "register leaves %d, insertion %.1f to %.1f ps, smallest at %s" $count $low $high $low_pin]

# EVERY LEAF, MACROS INCLUDED
foreach scene {WC BC} {
  puts "corner $scene"
  report_clock_latency -clocks clk -scenes $scene -digits 1
}
