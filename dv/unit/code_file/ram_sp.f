rtl/fmp_ram_sp.v
dv/models/fakeram7_256x32.v
dv/unit/code_file/tb_ram_sp.sv
