rtl/fmp_latency_timers.v
rtl/fmp_upd_policy.v
rtl/fmp_upd_arbiter.v
rtl/fmp_meas_sched.v
dv/sva/fmp_latency_timers_sva.sv
dv/sva/fmp_upd_arbiter_sva.sv
dv/unit/arbiter/tb_arbiter.sv
