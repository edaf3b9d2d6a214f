[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -I. fmp_lp_handshake.v fmp_lp_admit.v fmp_phyupd.v fmp_lp_freq_props.sv --top fmp_lp_freq_props
prep -top fmp_lp_freq_props

[files]
../rtl/fmp_defs.vh
../rtl/fmp_lp_handshake.v
../rtl/fmp_lp_admit.v
../rtl/fmp_phyupd.v
fmp_lp_freq_props.sv
