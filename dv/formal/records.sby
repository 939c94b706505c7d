[tasks]
bmc
cover

[options]
# A bounded proof. From reset, 20 cycles reach an L1A refused behind a full queue of two records
# and a record written behind two others (the cover task shows both by step 16), so every queue
# state and a refill of the queue after a copy lie within the bound.
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang --top records_harness -I rtl rtl/rdo/abd_rdo_accept.v rtl/rdo/abd_rdo_copy_compact.v rtl/rdo/abd_rdo_copy.v dv/formal/records_harness.sv
prep -top records_harness
flatten
# Payload words are data, checked in simulation and by the word proof
cutpoint w:u_copy.sparse_words w:u_copy.group_sums w:u_copy.carry_entry_next
opt_clean
memory_map
opt_clean
setundef -anyseq

[files]
rtl/abd_ctp_defs.vh ../../rtl/abd_ctp_defs.vh
rtl/rdo/abd_rdo_accept.v ../../rtl/rdo/abd_rdo_accept.v
rtl/rdo/abd_rdo_copy_compact.v ../../rtl/rdo/abd_rdo_copy_compact.v
rtl/rdo/abd_rdo_copy.v ../../rtl/rdo/abd_rdo_copy.v
dv/formal/records_harness.sv records_harness.sv
