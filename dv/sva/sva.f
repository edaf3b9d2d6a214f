dv/sva/fmp_cmd_inject_sva.sv
dv/sva/fmp_code_file_sva.sv
dv/sva/fmp_csr_sva.sv
dv/sva/fmp_latency_timers_sva.sv
dv/sva/fmp_phyupd_sva.sv
dv/sva/fmp_ctrlupd_sva.sv
dv/sva/fmp_rdc_tracker_sva.sv
dv/sva/fmp_upd_arbiter_sva.sv
dv/sva/fmp_lp_freq_sva.sv
dv/sva/fmp_osc_tracker_sva.sv
dv/sva/fmp_train_seq_sva.sv
dv/sva/fmp_vref_tracker_sva.sv
dv/sva/fmp_vref_hold_sva.sv
dv/sva/fmp_retrain_sva.sv
