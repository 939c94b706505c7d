`verilator_config

// The sort latency is read by the instantiating units and testbenches, not inside the network
lint_off -rule UNUSEDPARAM -file "*rtl/common/abd_sort_network.v" -match "*'LATENCY'*"

// The tile count is for reports and testbenches that check the macro mapping
lint_off -rule UNUSEDPARAM -file "*rtl/common/abd_ram_1rw.v" -match "*'TILES'*"
lint_off -rule UNUSEDPARAM -file "*rtl/common/abd_ram_1r1w.v" -match "*'TILES'*"

// The last macro column is padded past WIDTH, and its top read bits are left open
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/abd_ram_1rw.v" -match "*'row_read'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/abd_ram_1r1w.v" -match "*'row_read'*"
