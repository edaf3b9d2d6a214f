+incdir+rtl
rtl/fmp_ram_sp.v
dv/models/fakeram7_256x32.v
rtl/fmp_train_ucode.v
rtl/fmp_train_cost.v
rtl/fmp_train_eval.v
rtl/fmp_train_results.v
rtl/fmp_train_seq.v
rtl/fmp_train_ctrl.v
rtl/fmp_train_word.v
dv/sva/fmp_train_seq_sva.sv
dv/unit/train_seq_smoke/tb_train_seq_smoke.sv
