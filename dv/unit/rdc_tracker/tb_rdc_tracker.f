+incdir+rtl
rtl/fmp_clock_gate.v
rtl/fmp_lp_clock_enables.v
rtl/fmp_rdc_sample.v
rtl/fmp_rdc_tracker.v
dv/sva/fmp_rdc_tracker_sva.sv
dv/unit/rdc_tracker/tb_rdc_tracker.sv
