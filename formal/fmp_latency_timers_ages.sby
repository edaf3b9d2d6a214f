[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 3
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc yices
bmc: smtbmc yices
cover: smtbmc yices

[script]
read_slang -I. fmp_latency_timers.v fmp_latency_timers_ages_props.sv --top fmp_latency_timers_ages_props
prep -top fmp_latency_timers_ages_props

[files]
../rtl/fmp_defs.vh
../rtl/fmp_latency_timers.v
fmp_latency_timers_ages_props.sv
