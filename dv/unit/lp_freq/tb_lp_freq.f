-F rtl/fmp_large.f
-f dv/models/fmp_macros.f
-f dv/sva/sva.f
dv/unit/lp_freq/tb_lp_freq.sv
