rtl/fmp_upd_policy.v
rtl/fmp_meas_sched.v
rtl/fmp_upd_arbiter.v
rtl/fmp_code_stream.v
rtl/fmp_phyupd.v
rtl/fmp_ctrlupd.v
dv/sva/fmp_upd_arbiter_sva.sv
dv/sva/fmp_phyupd_sva.sv
dv/sva/fmp_ctrlupd_sva.sv
dv/unit/arbiter/tb_batch_window.sv
