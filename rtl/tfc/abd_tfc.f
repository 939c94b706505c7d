rtl/tfc/abd_tfc_gap.v
rtl/tfc/abd_tfc_frame.v
rtl/tfc/abd_tfc.v
