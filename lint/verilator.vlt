`verilator_config

// the clock-gate wrapper is the one intended latch; synthesis maps it to the library's gate
lint_off -rule LATCH -file "*rtl/fmp_clock_gate.v"

// inputs and configuration of the ctrlupd engine, the low-power and frequency-change controller,
// the oscillator tracker and the training sequencer, which the top ties until those units exist
lint_off -rule UNUSEDSIGNAL -file "*rtl/fmp_top.v" -match "*'dfi_ctrlupd_req'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fmp_top.v" -match "*'dfi_lp_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fmp_top.v" -match "*'dfi_init_start'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fmp_top.v" -match "*'dfi_frequency'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fmp_top.v" -match "*'cfg_osc_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fmp_top.v" -match "*'cfg_tctrlupd_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fmp_top.v" -match "*'cfg_tlp_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fmp_top.v" -match "*'cfg_lp_drain'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fmp_top.v" -match "*'cfg_tinit_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fmp_top.v" -match "*'cfg_train_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fmp_top.v" -match "*'train_start'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fmp_top.v" -match "*'cfg_freq_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fmp_top.v" -match "*'ctrlupd_grant'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fmp_top.v" -match "*'ctrlupd_work'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fmp_top.v" -match "*'lp_grant'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fmp_top.v" -match "*'freq_grant'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fmp_top.v" -match "*'seq_req_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fmp_top.v" -match "*'seq_done'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fmp_top.v" -match "*'seq_ok'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fmp_top.v" -match "*'seq_refused'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fmp_top.v" -match "*'osc_delta_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fmp_top.v" -match "*'train_wr_ready'*"

// the oscillator tracker and training read the routed kind and set point of a return; the
// read-center tracker does not
lint_off -rule UNUSEDSIGNAL -file "*rtl/fmp_top.v" -match "*'ret_kind'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fmp_top.v" -match "*'ret_fsp'*"

// the small build has one channel; the register keeps all four enable bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/fmp_top.v" -match "*'cfg_ch_en'*"
