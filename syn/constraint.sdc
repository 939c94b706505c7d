# CLOCKS
# Core clock at 360 MHz, locked at nine cycles per 40 MHz bunch crossing (ASAP7 units are ps)
set clk_period 2778
create_clock -name clk -period $clk_period [get_ports clk]

# The flop that drives a core input sits in a neighbouring unit on the same balanced clock tree, so
# its clock arrives with about the insertion delay of our own tree. Core inputs are therefore
# timed from a virtual clock with that delay as source latency, and the same delay stands in for
# our tree until it is built. Without it, every registered input fails hold by the whole insertion
# delay once the tree exists.
set tree_latency 200
set_clock_latency $tree_latency [get_clocks clk]
create_clock -name clk_io -period $clk_period

# A unit whose own tree is deeper than 200 ps takes the source latency of its inputs from its own
# measured tree (ABD_IO_LATENCY, set per unit in syn/pnr.mk), because its neighbours then sit on
# a balanced tree of the same depth
set io_latency $tree_latency
if {[info exists ::env(ABD_IO_LATENCY)] && $::env(ABD_IO_LATENCY) ne ""} {
  set io_latency $::env(ABD_IO_LATENCY)
}
set_clock_latency -source $io_latency [get_clocks clk_io]

# APB clock at its fastest, equal to clk, asynchronous to the core. pclk may run anywhere from
# clk down to clk/32, and the slave's logic must close at the fastest of these.
set pclk_period $clk_period

# The APB master's flops hang on the slave's own pclk tree, so its inputs start from a virtual
# clock with that tree's delay as source latency. After CTS (make pnr-tree UNIT=rdo PART=apb_regs)
# the tree reaches its first register leaf at 107.9 ps at WC and 55.7 ps at BC, and after routing
# at 95.9 ps and 47.6 ps. One latency serves both corners, so hold is checked from below the BC
# leaf and setup from the WC leaf, which also stands in for the tree until it is built.
set pclk_latency 105
set pclk_latency_early 45
if {[llength [get_ports -quiet pclk]]} {
  create_clock -name pclk -period $pclk_period [get_ports pclk]
  set_clock_latency $pclk_latency [get_clocks pclk]
  create_clock -name pclk_io -period $pclk_period
} elseif {[llength [get_ports -quiet presetn]]} {
  # A block without pclk that takes presetn (the register file of rdo) gets it from the APB domain
  create_clock -name pclk_io -period $pclk_period
}
if {[llength [get_clocks -quiet pclk_io]]} {
  set_clock_latency -source -late $pclk_latency [get_clocks pclk_io]
  set_clock_latency -source -early $pclk_latency_early [get_clocks pclk_io]
}

# CLOCK CROSSINGS
set core_clocks [get_clocks {clk clk_io}]
set apb_clocks [get_clocks -quiet {pclk pclk_io}]
if {[llength $apb_clocks]} {
  # The request fields (m_addr, m_wdata, m_write into op_addr_reg, op_wdata_reg, op_write_reg) and
  # the answer (m_rdata, m_error into PRDATA, PSLVERR) are held while their qualifier is high and
  # sampled one destination edge after its second synchronizer flop. Each bit must therefore arrive
  # within two destination periods. Every path between the domains is bounded to one period,
  # without clock latency, which leaves the other period for the qualifier's own arrival, its
  # settling and the skew between the two trees.
  set crossing_bound [expr {min($clk_period, $pclk_period)}]
  set_max_delay -ignore_clock_latency $crossing_bound -from $apb_clocks -to $core_clocks
  set_max_delay -ignore_clock_latency $crossing_bound -from $core_clocks -to $apb_clocks

  # The handshake keeps the data stable for periods around every sampling edge, and the two
  # clocks have no phase relation, so a hold check across them means nothing
  set_false_path -hold -from $apb_clocks -to $core_clocks
  set_false_path -hold -from $core_clocks -to $apb_clocks

  # The first flop of a two-flop synchronizer (abd_sync_bits, abd_reset_sync) takes a bit from the
  # other domain at any time and may go metastable, so its input is not timed. These are the
  # request, acknowledge, busy and reset echo bits and the two resets.
  set synchronizers [get_cells -quiet -hierarchical *_sync*capture_reg*]
  if {[llength $synchronizers]} {
    set_false_path -to $synchronizers
  }
}

# PLL jitter plus the skew allowance of a clock tree that is not built yet
set_clock_uncertainty -setup 60 [all_clocks]
# Skew only, because jitter is common to launch and capture of a hold check
set_clock_uncertainty -hold 20 [all_clocks]

# PORT ENVIRONMENT
# Ports are driven and loaded as the flow's own synthesis assumes (BUFx2, about 4 fF)
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs]
set_load 3.898 [all_outputs]

# PORT GROUPS
set core_inputs {}
set apb_inputs {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {$name eq "clk" || $name eq "pclk"} {
    continue
  } elseif {$name eq "presetn" || [string match s_apb_* $name]} {
    lappend apb_inputs $port
  } else {
    lappend core_inputs $port
  }
}

set core_outputs {}
set apb_outputs {}
foreach port [all_outputs] {
  if {[string match s_apb_* [get_full_name $port]]} {
    lappend apb_outputs $port
  } else {
    lappend core_outputs $port
  }
}

# CORE PORTS
# A core input comes from a flop in the PHY or in a neighbouring unit, and 0.8 ns covers its
# clock-to-output and the top-level wire
set_input_delay -max 800 -clock clk_io $core_inputs
# The fastest driver is a flop with nothing but a short wire after it
set_input_delay -min 25 -clock clk_io $core_inputs
# A core output goes to a flop behind the same kind of top-level wire
set_output_delay -max 800 -clock clk $core_outputs
# The top-level wire covers the receiving flop's hold time
set_output_delay -min 0 -clock clk $core_outputs

# APB PORTS
if {[llength [get_clocks -quiet pclk_io]]} {
  # The master keeps 30 percent of the pclk period for its clock-to-output and wire, about the
  # 800 ps of a core input at the same period, and the slave's logic has the other 70 percent
  set apb_budget [expr {round(0.3 * $pclk_period)}]
  set_input_delay -max $apb_budget -clock pclk_io $apb_inputs
  set_input_delay -min 25 -clock pclk_io $apb_inputs
  # PRDATA, PREADY and PSLVERR feed the master's decode, which gets the same 30 percent
  if {[llength $apb_outputs]} {
    set_output_delay -max $apb_budget -clock pclk $apb_outputs
    set_output_delay -min 0 -clock pclk $apb_outputs
  }
}
