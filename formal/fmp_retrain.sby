[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 48

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I. fmp_retrain.v fmp_retrain_props.sv --top fmp_retrain_props
prep -top fmp_retrain_props

[files]
../rtl/fmp_defs.vh
../rtl/fmp_retrain.v
fmp_retrain_props.sv
