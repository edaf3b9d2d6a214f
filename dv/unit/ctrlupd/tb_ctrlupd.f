+incdir+rtl
rtl/fmp_ctrlupd.v
dv/sva/fmp_ctrlupd_sva.sv
dv/unit/ctrlupd/tb_ctrlupd.sv
