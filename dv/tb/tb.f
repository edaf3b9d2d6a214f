+incdir+dv/tb
+incdir+dv/tests
+incdir+dv/models
+incdir+dv/ref
dv/ref/fmp_ref_model.sv
dv/models/fmp_tb_phy_dram.sv
dv/tb/fmp_tb_dfi_ctrl.sv
dv/tb/fmp_tb_invariants.sv
dv/tb/fmp_tb_cover.sv
dv/tb/fmp_tb_bus.sv
dv/tb/tb_top.sv
