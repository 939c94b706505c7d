[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang --top derand_harness -I rtl rtl/common/abd_ram_1r1w.v rtl/lnk/abd_lnk_crc.v rtl/rdo/abd_rdo_crc.v rtl/rdo/abd_rdo_derand.v rtl/rdo/abd_rdo_packet.v dv/formal/derand_harness.sv
prep -top derand_harness
# The CRC value is checked in simulation; its XOR trees only slow the solver here
cutpoint w:*u_step.state_next
opt_clean
memory_map
opt_clean
# Part-selects past the end read x, which may be anything here
setundef -anyseq

[files]
rtl/abd_ctp_defs.vh ../../rtl/abd_ctp_defs.vh
rtl/common/abd_ram_1r1w.v ../../rtl/common/abd_ram_1r1w.v
rtl/lnk/abd_lnk_crc.v ../../rtl/lnk/abd_lnk_crc.v
rtl/rdo/abd_rdo_crc.v ../../rtl/rdo/abd_rdo_crc.v
rtl/rdo/abd_rdo_derand.v ../../rtl/rdo/abd_rdo_derand.v
rtl/rdo/abd_rdo_packet.v ../../rtl/rdo/abd_rdo_packet.v
dv/formal/derand_harness.sv derand_harness.sv
