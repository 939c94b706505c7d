`verilator_config
// One coverage_off line per group of RTL files left out of make coverage, each with its reason

// Models of the PDK's fakeram and fakeregfile macros, which layout replaces
coverage_off -file "rtl/common/macros/*"

// Counters in these combinational trees make Verilator settle them as loops (UNOPTFLAT), which
// made the acc unit test eight times slower and every whole-chip case several times slower
coverage_off -file "rtl/acc/abd_acc_segment_sum.v"
coverage_off -file "rtl/acc/abd_acc_segment_extreme.v"
coverage_off -file "rtl/acc/abd_acc_route.v"

// Constant functions that only the elaborator calls, to pick the RAM macro tiling, to schedule the
// sort network's levels, to count the carry-save levels (in the tree and in out's energy sum), to
// build the CRC matrix and to give unp's layer regions their reset values. Nothing calls them in
// simulation or in the netlist, so their points stay at zero in every build.
coverage_off -file "rtl/common/abd_ram_1r1w.v" -lines 29-91
coverage_off -file "rtl/common/abd_ram_1rw.v" -lines 29-99
coverage_off -file "rtl/common/abd_sort_network.v" -lines 33-102
coverage_off -file "rtl/common/abd_csa_tree.v" -lines 15-45
coverage_off -file "rtl/lnk/abd_lnk_crc.v" -lines 14-36
coverage_off -file "rtl/unp/abd_unp_tables.v" -lines 50-57
coverage_off -file "rtl/out/abd_out_energy_sum.v" -lines 17-28

// The seed table's 256 entries decode every value of its 8-bit index, so its default arm is dead
coverage_off -file "rtl/prp/abd_prp_recip_table.v" -lines 265

// The fraction table's 64 entries decode every value of its 6-bit index, so its default arm is dead
coverage_off -file "rtl/sed/abd_sed_log2_table.v" -lines 73

// A width is at most half its coordinate's range (95.5 phi bins, 24,448 in u8.8), well below the
// 2^16 at which the width path would clamp to 0xFFFF, so the clamp arm is dead for any real cluster
coverage_off -file "rtl/prp/abd_prp_width.v" -lines 239

// hst sends one or two rows on every valid cycle and takes two rows on its end cycle, so the rank
// stage's row_valid is 01 or 11 and the fall-through of this if chain is dead
coverage_off -file "rtl/sed/abd_sed.v" -lines 199
