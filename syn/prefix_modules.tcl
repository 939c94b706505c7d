yosys read_verilog $::env(ABD_NETLIST)

# Every module under the unit's top takes the prefix, and so do the cells that instantiate it
set top $::env(ABD_TOP)
set modules [yosys tee -q -s result.string select -list-mod =* =$top %d]
foreach old [split [string trim $modules] "\n"] {
  set new $::env(ABD_PREFIX)[string trimleft $old "\\"]
  yosys rename $old $new
  yosys chtype -map $old $new
}

yosys write_verilog -noattr -nohex -nodec $::env(ABD_OUTPUT)
