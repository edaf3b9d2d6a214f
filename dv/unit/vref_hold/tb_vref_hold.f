+incdir+rtl
rtl/fmp_vref_hold.v
dv/sva/fmp_vref_hold_sva.sv
dv/unit/vref_hold/tb_vref_hold.sv
