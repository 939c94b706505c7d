rtl/bdt/abd_bdt_tables.v
rtl/bdt/abd_bdt_tree.v
rtl/bdt/abd_bdt_sum.v
rtl/bdt/abd_bdt.v
