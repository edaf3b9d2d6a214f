+incdir+rtl
rtl/fmp_csr_array.v
rtl/fmp_csr_shadow_word.v
rtl/fmp_csr_shadow.v
rtl/fmp_csr_config.v
rtl/fmp_csr_status.v
rtl/fmp_csr.v
dv/sva/fmp_csr_sva.sv
dv/unit/csr/tb_csr.sv
