rtl/out/abd_out_energy_sum.v
rtl/out/abd_out_rank.v
rtl/out/abd_out.v
