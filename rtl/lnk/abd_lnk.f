rtl/common/abd_ram_1r1w.v
rtl/lnk/abd_lnk_crc.v
rtl/lnk/abd_lnk_second.v
rtl/lnk/abd_lnk_lane.v
rtl/lnk/abd_lnk.v
