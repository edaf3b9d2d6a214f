+incdir+rtl
rtl/fmp_retrain.v
dv/sva/fmp_retrain_sva.sv
dv/unit/retrain/tb_retrain.sv
