[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang -I. fmp_meas_sched.v fmp_meas_sched_props.sv --top fmp_meas_sched_props
bmc: read_slang -I. -DFMP_NEED_BOUND fmp_meas_sched.v fmp_meas_sched_props.sv --top fmp_meas_sched_props
cover: read_slang -I. fmp_meas_sched.v fmp_meas_sched_props.sv --top fmp_meas_sched_props
prep -top fmp_meas_sched_props

[files]
../rtl/fmp_defs.vh
../rtl/fmp_meas_sched.v
fmp_meas_sched_props.sv
