rtl/twr/abd_twr_slot.v
rtl/twr/abd_twr.v
