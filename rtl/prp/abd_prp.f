rtl/prp/abd_prp_recip_table.v
rtl/prp/abd_prp_recip.v
rtl/prp/abd_prp_ratio.v
rtl/prp/abd_prp_root_digit.v
rtl/prp/abd_prp_width.v
rtl/prp/abd_prp_lane.v
rtl/prp/abd_prp.v
