rtl/clu/abd_clu_deadline.v
rtl/clu/abd_clu_control.v
rtl/clu/abd_clu_seeds.v
rtl/clu/abd_clu_assign.v
rtl/clu/abd_clu_tables.v
rtl/clu/abd_clu_split_table.v
rtl/clu/abd_clu_split_cell.v
rtl/clu/abd_clu_split.v
rtl/clu/abd_clu_output.v
rtl/clu/abd_clu.v
