rtl/common/abd_ram_1rw.v
rtl/common/abd_ram_1r1w.v
rtl/common/abd_sync_bits.v
rtl/common/abd_reset_sync.v
rtl/common/abd_sort_network.v
rtl/common/abd_csa_tree.v
