+incdir+rtl
rtl/fmp_lp_handshake.v
rtl/fmp_lp_admit.v
rtl/fmp_lp_clock_enables.v
rtl/fmp_lp_freq.v
dv/sva/fmp_lp_freq_sva.sv
dv/unit/lp_freq/tb_lp_freq_ca.sv
