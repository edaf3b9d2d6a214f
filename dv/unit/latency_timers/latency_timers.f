+incdir+rtl
rtl/fmp_latency_timers.v
dv/sva/fmp_latency_timers_sva.sv
dv/unit/latency_timers/tb_latency_timers.sv
