+incdir+rtl
rtl/fmp_lp_clock_enables.v
dv/unit/lp_freq/tb_lp_clock_enables.sv
