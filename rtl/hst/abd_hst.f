rtl/hst/abd_hst_csa_tree.v
rtl/hst/abd_hst_merge.v
rtl/hst/abd_hst_scatter_bin.v
rtl/hst/abd_hst_smooth_bin.v
rtl/hst/abd_hst_smooth_window.v
rtl/hst/abd_hst_smooth.v
rtl/hst/abd_hst_engine.v
rtl/hst/abd_hst.v
