rtl/common/abd_sync_bits.v
rtl/common/abd_reset_sync.v
rtl/rdo/abd_rdo_apb.v
rtl/rdo/abd_rdo_regs.v
rtl/rdo/abd_rdo.v
