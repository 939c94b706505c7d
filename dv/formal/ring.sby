[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang --top ring_harness -I rtl rtl/common/abd_ram_1rw.v rtl/rdo/abd_rdo_ring.v dv/formal/ring_harness.sv
prep -top ring_harness
memory_map
opt_clean

[files]
rtl/abd_ctp_defs.vh ../../rtl/abd_ctp_defs.vh
rtl/common/abd_ram_1rw.v ../../rtl/common/abd_ram_1rw.v
rtl/rdo/abd_rdo_ring.v ../../rtl/rdo/abd_rdo_ring.v
dv/formal/ring_harness.sv ring_harness.sv
