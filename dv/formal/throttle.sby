[tasks]
depth0 prove
depth1 prove
depth3 prove
depth15 prove
decision prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 60

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
depth0: read_slang --top throttle_harness -G THROTTLE_DEPTH=0 -I rtl rtl/rdo/abd_rdo_accept.v dv/formal/throttle_harness.sv
depth1: read_slang --top throttle_harness -G THROTTLE_DEPTH=1 -I rtl rtl/rdo/abd_rdo_accept.v dv/formal/throttle_harness.sv
depth3: read_slang --top throttle_harness -G THROTTLE_DEPTH=3 -I rtl rtl/rdo/abd_rdo_accept.v dv/formal/throttle_harness.sv
depth15: read_slang --top throttle_harness -G THROTTLE_DEPTH=15 -I rtl rtl/rdo/abd_rdo_accept.v dv/formal/throttle_harness.sv
decision: read_slang --top throttle_harness -G THROTTLE_DEPTH=2 -G FREE_SENDER=1 -I rtl rtl/rdo/abd_rdo_accept.v dv/formal/throttle_harness.sv
cover: read_slang --top throttle_harness -G THROTTLE_DEPTH=1 -I rtl rtl/rdo/abd_rdo_accept.v dv/formal/throttle_harness.sv
prep -top throttle_harness
memory_map
opt_clean

[files]
rtl/abd_ctp_defs.vh ../../rtl/abd_ctp_defs.vh
rtl/rdo/abd_rdo_accept.v ../../rtl/rdo/abd_rdo_accept.v
dv/formal/throttle_harness.sv throttle_harness.sv
