`verilator_config

// The sort latency is read by the instantiating units and testbenches, not inside the network
lint_off -rule UNUSEDPARAM -file "*rtl/common/abd_sort_network.v" -match "*'LATENCY'*"

// The tile count is for reports and testbenches that check the macro mapping
lint_off -rule UNUSEDPARAM -file "*rtl/common/abd_ram_1rw.v" -match "*'TILES'*"
lint_off -rule UNUSEDPARAM -file "*rtl/common/abd_ram_1r1w.v" -match "*'TILES'*"

// The last macro column is padded past WIDTH, and its top read bits are left open
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/abd_ram_1rw.v" -match "*'row_read'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/abd_ram_1r1w.v" -match "*'row_read'*"

// The vote reads the row, layer, phi and energy of a record and the low tower index bits; the cell
// type and the rest of the tower index are read by the calibration pipeline
lint_off -rule UNUSEDSIGNAL -file "*rtl/unp/abd_unp_vote.v" -match "*'record'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/unp/abd_unp_vote.v" -match "*'tower_index'*"

// The low product bits are the fraction that the floor shifts of the cell arithmetic drop
lint_off -rule UNUSEDSIGNAL -file "*rtl/unp/abd_unp.v" -match "*'product*'*"
// The unpacker reads only the rows, phi bins and lane mask of the scalar set
lint_off -rule UNUSEDSIGNAL -file "*rtl/unp/abd_unp.v" -match "*'scalars'*"
// Reserved register bits are ignored on write
lint_off -rule UNUSEDSIGNAL -file "*rtl/unp/abd_unp_tables.v" -match "*'cfg_wdata'*"
