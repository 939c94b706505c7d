`verilator_config
// One coverage_off line per group of RTL files left out of make coverage, each with its reason

// Models of the PDK's fakeram and fakeregfile macros, which layout replaces
coverage_off -file "rtl/common/macros/*"

// Counters in these combinational trees make Verilator settle them as loops (UNOPTFLAT), which
// made the acc unit test eight times slower and every whole-chip case several times slower
coverage_off -file "rtl/acc/abd_acc_segment_sum.v"
coverage_off -file "rtl/acc/abd_acc_segment_extreme.v"
coverage_off -file "rtl/acc/abd_acc_route.v"
