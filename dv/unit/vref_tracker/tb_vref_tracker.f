+incdir+rtl
rtl/fmp_clock_gate.v
rtl/fmp_vref_sample.v
rtl/fmp_vref_tracker.v
dv/sva/fmp_vref_tracker_sva.sv
dv/unit/vref_tracker/tb_vref_tracker.sv
