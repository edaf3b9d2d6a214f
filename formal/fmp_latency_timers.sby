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
read_slang -I. fmp_latency_timers.v fmp_latency_timers_props.sv --top fmp_latency_timers_props
prep -top fmp_latency_timers_props

[files]
../rtl/fmp_defs.vh
../rtl/fmp_latency_timers.v
fmp_latency_timers_props.sv
