rtl/fmp_ram_sp.v
rtl/fmp_delta_queue.v
rtl/fmp_code_stream.v
rtl/fmp_code_file.v
rtl/fmp_train_guard.v
dv/models/fakeram7_256x32.v
dv/sva/fmp_code_file_sva.sv
dv/unit/code_file/tb_code_file.sv
