rtl/sed/abd_sed_log2_table.v
rtl/sed/abd_sed_weight.v
rtl/sed/abd_sed_peak.v
rtl/sed/abd_sed_rank.v
rtl/sed/abd_sed.v
