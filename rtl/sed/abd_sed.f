rtl/sed/abd_sed_peak.v
rtl/sed/abd_sed_rank.v
rtl/sed/abd_sed.v
