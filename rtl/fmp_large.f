+incdir+.
fmp_reset_sync.v
fmp_clock_gate.v
fmp_ram_sp.v
fmp_csr_shadow_word.v
fmp_csr_shadow.v
fmp_csr_array.v
fmp_csr_config.v
fmp_csr_status.v
fmp_csr.v
fmp_phyupd.v
fmp_ctrlupd.v
fmp_latency_timers.v
fmp_upd_policy.v
fmp_meas_sched.v
fmp_upd_arbiter.v
fmp_lp_handshake.v
fmp_lp_admit.v
fmp_lp_clock_enables.v
fmp_lp_freq.v
fmp_code_stream.v
fmp_code_file.v
fmp_train_guard.v
fmp_cmd_inject.v
fmp_rdc_tracker.v
fmp_rdc_sample.v
fmp_vref_tracker.v
fmp_vref_sample.v
fmp_vref_hold.v
fmp_osc_tracker.v
fmp_osc_meas.v
fmp_osc_need.v
fmp_osc_recip.v
fmp_osc_filter.v
fmp_retrain.v
fmp_train_seq.v
fmp_train_ctrl.v
fmp_train_word.v
fmp_train_ucode.v
fmp_train_eval.v
fmp_train_cost.v
fmp_train_results.v
fmp_train_wait.v
fmp_delta_queue.v
fmp_read_tags.v
fmp_seq_player.v
fmp_top.v
