+incdir+../../../rtl
../../../rtl/fmp_phyupd.v
../../sva/fmp_phyupd_sva.sv
fmp_phyupd_tb.sv
