+incdir+rtl
rtl/common/abd_ram_1rw.v
rtl/common/abd_ram_1r1w.v
rtl/common/abd_sync_bits.v
rtl/common/abd_reset_sync.v
rtl/lnk/abd_lnk_crc.v
rtl/rdo/abd_rdo_apb.v
rtl/rdo/abd_rdo_regs.v
rtl/rdo/abd_rdo_ring.v
rtl/rdo/abd_rdo_frame_writer.v
rtl/rdo/abd_rdo_tower_writer.v
rtl/rdo/abd_rdo_pointer.v
rtl/rdo/abd_rdo_accept.v
rtl/rdo/abd_rdo_stats.v
rtl/rdo/abd_rdo_timing.v
rtl/rdo/abd_rdo_crc.v
rtl/rdo/abd_rdo_derand.v
rtl/rdo/abd_rdo_packet.v
rtl/rdo/abd_rdo_copy_compact.v
rtl/rdo/abd_rdo_copy.v
rtl/rdo/abd_rdo_readout.v
rtl/rdo/abd_rdo.v
