# Report steps shared by the unit timing (timing.tcl, in OpenROAD) and the top's (timing_top.tcl,
# in OpenSTA)

# Worst slack and pins of each path class among the worst endpoints. A path end is an input or an
# output at a port and $inside elsewhere. Path ends do not outlive the next search, so only the
# slack and the pins are kept.
proc worst_by_class {depth inside args} {
  set worst [dict create]
  foreach path [find_timing_paths -path_delay max -group_path_count $depth -endpoint_path_count 1 \
      -sort_by_slack {*}$args] {
    set start [get_property $path startpoint]
    set end [get_property $path endpoint]
    set from [expr {[get_property $start is_port] ? "input" : $inside}]
    set to [expr {[get_property $end is_port] ? "output" : $inside}]
    if {![dict exists $worst "$from to $to"]} {
      dict set worst "$from to $to" [list [get_property $path slack] $start $end]
    }
  }
  return $worst
}

# One line for each class, in the order given
proc report_path_classes {report_file classes names depth} {
  set report [open $report_file a]
  puts $report ""
  puts $report "path classes"
  foreach class $names {
    if {[dict exists $classes $class]} {
      lassign [dict get $classes $class] slack start end
      set slack [format "%.1f ps  %s -> %s" $slack [get_full_name $start] [get_full_name $end]]
    } else {
      set slack "none among the $depth worst endpoints of its search"
    }
    puts $report [format "  %-22s%s" $class $slack]
  }
  close $report
}

# check_setup prints nothing when every endpoint is constrained and every port has its delays
proc report_constraint_check {report_file} {
  set report [open $report_file a]
  puts $report "constraint check"
  close $report
  set size [file size $report_file]
  check_setup -verbose >> $report_file
  if {[file size $report_file] == $size} {
    set report [open $report_file a]
    puts $report "  clean (no unconstrained endpoint, missing port delay or combinational loop)"
    close $report
  }
}

# Peak resident memory of this process
proc report_peak_memory {report_file} {
  set channel [open /proc/self/status]
  regexp {VmHWM:\s*(\d+)} [read $channel] match peak
  close $channel
  set report [open $report_file a]
  puts $report ""
  puts $report [format "sta peak memory %.1f GB" [expr {$peak / 1048576.0}]]
  close $report
}
