+incdir+rtl
+incdir+dv/ref
rtl/fmp_train_seq.v
dv/unit/train_seq/tb_train_seq.sv
