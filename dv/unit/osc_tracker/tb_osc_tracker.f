+incdir+rtl
rtl/fmp_clock_gate.v
rtl/fmp_osc_recip.v
rtl/fmp_osc_filter.v
rtl/fmp_osc_meas.v
rtl/fmp_osc_need.v
rtl/fmp_osc_tracker.v
dv/sva/fmp_osc_tracker_sva.sv
dv/unit/osc_tracker/tb_osc_tracker.sv
