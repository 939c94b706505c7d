# Raises the buffer limit of the CTS timing repair for a run that sets ABD_MAX_BUFFER_PERCENT.
# The flow calls repair_timing with the tool's default limit of 20 percent of the instances, which
# the hold repair of clu's RAM write-data pins at four records per cycle reaches.
rename repair_timing_helper abd_repair_timing_helper

proc repair_timing_helper { args } {
  abd_repair_timing_helper {*}$args -max_buffer_percent $::env(ABD_MAX_BUFFER_PERCENT)
}
