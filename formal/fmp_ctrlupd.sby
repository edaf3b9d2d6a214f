[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -I. fmp_ctrlupd.v fmp_ctrlupd_props.sv --top fmp_ctrlupd_props
prep -top fmp_ctrlupd_props

[files]
../rtl/fmp_defs.vh
../rtl/fmp_ctrlupd.v
fmp_ctrlupd_props.sv
