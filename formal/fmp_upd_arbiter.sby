[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 30
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -I. fmp_upd_policy.v fmp_meas_sched.v fmp_upd_arbiter.v fmp_upd_arbiter_props.sv --top fmp_upd_arbiter_props
prep -top fmp_upd_arbiter_props

[files]
../rtl/fmp_defs.vh
../rtl/fmp_upd_policy.v
../rtl/fmp_meas_sched.v
../rtl/fmp_upd_arbiter.v
fmp_upd_arbiter_props.sv
