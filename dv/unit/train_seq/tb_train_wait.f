+incdir+rtl
rtl/fmp_train_wait.v
dv/sva/fmp_train_seq_sva.sv
dv/unit/train_seq/tb_train_wait.sv
