rtl/fmp_ram_sp.v
dv/models/fakeram7_256x32.v
rtl/fmp_read_tags.v
rtl/fmp_seq_player.v
rtl/fmp_cmd_inject.v
dv/sva/fmp_cmd_inject_sva.sv
dv/unit/cmd_inject/tb_cmd_inject.sv
