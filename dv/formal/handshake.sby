[tasks]
prove
div4 prove
div32 prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 120
cover: mode cover
cover: depth 180
multiclock on

[engines]
prove: abc pdr
bmc: smtbmc yices
cover: smtbmc yices

[script]
read_slang -I rtl rtl/common/abd_sync_bits.v rtl/common/abd_reset_sync.v rtl/rdo/abd_rdo_apb.v rtl/rdo/abd_rdo_regs.v
read_verilog -formal -sv -I rtl handshake_harness.sv
div4: chparam -set PCLK_RATIO 4 handshake_harness
div32: chparam -set PCLK_RATIO 32 handshake_harness
prep -top handshake_harness
flatten
# Data and the scalar banks do not steer the handshake, so they are left free
cutpoint w:u_regs.cfg_scalars0 w:u_regs.cfg_scalars1 w:u_regs.op_wdata_reg w:u_regs.m_rdata
cutpoint w:u_regs.unit_cfg_wdata_reg w:u_apb.s_apb_prdata w:u_apb.m_wdata w:pwdata
opt_clean

[files]
rtl/abd_ctp_defs.vh ../../rtl/abd_ctp_defs.vh
rtl/common/abd_sync_bits.v ../../rtl/common/abd_sync_bits.v
rtl/common/abd_reset_sync.v ../../rtl/common/abd_reset_sync.v
rtl/rdo/abd_rdo_apb.v ../../rtl/rdo/abd_rdo_apb.v
rtl/rdo/abd_rdo_regs.v ../../rtl/rdo/abd_rdo_regs.v
handshake_harness.sv
