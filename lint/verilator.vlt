`verilator_config

// the clock-gate wrapper is the one intended latch; synthesis maps it to the library's gate
lint_off -rule LATCH -file "*rtl/fmp_clock_gate.v"

// the low-power controller decodes the owner itself, so the arbiter's low-power and
// frequency grants have no reader at the top
lint_off -rule UNUSEDSIGNAL -file "*rtl/fmp_top.v" -match "*'lp_grant'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fmp_top.v" -match "*'freq_grant'*"

// the small build has one channel; the register keeps all four enable bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/fmp_top.v" -match "*'cfg_ch_en'*"

// the trackers keep the set point of a measurement's start themselves, so the set point that
// the injector routes with each return has no reader
lint_off -rule UNUSEDSIGNAL -file "*rtl/fmp_top.v" -match "*'ret_fsp'*"
