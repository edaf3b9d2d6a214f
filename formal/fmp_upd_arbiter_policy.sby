[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 6
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
bmc: smtbmc yices
cover: smtbmc yices

[script]
read_slang -I. fmp_upd_policy.v fmp_upd_arbiter_policy_props.sv --top fmp_upd_arbiter_policy_props
prep -top fmp_upd_arbiter_policy_props

[files]
../rtl/fmp_defs.vh
../rtl/fmp_upd_policy.v
fmp_upd_arbiter_policy_props.sv
