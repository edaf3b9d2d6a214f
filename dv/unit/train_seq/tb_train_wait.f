+incdir+rtl
rtl/fmp_train_wait.v
dv/unit/train_seq/tb_train_wait.sv
