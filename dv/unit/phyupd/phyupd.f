+incdir+rtl
rtl/fmp_phyupd.v
dv/sva/fmp_phyupd_sva.sv
dv/unit/phyupd/fmp_phyupd_tb.sv
