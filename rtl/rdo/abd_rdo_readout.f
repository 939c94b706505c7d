+incdir+rtl
rtl/common/abd_ram_1r1w.v
rtl/lnk/abd_lnk_crc.v
rtl/rdo/abd_rdo_crc.v
rtl/rdo/abd_rdo_derand.v
rtl/rdo/abd_rdo_packet.v
rtl/rdo/abd_rdo_copy_compact.v
rtl/rdo/abd_rdo_copy.v
rtl/rdo/abd_rdo_readout.v
