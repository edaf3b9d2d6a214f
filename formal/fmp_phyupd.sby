[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -I. fmp_phyupd.v fmp_phyupd_props.sv --top fmp_phyupd_props
prep -top fmp_phyupd_props

[files]
../rtl/fmp_defs.vh
../rtl/fmp_phyupd.v
fmp_phyupd_props.sv
