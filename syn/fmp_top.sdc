# 360 MHz DFI clock, which also clocks APB; ASAP7 time unit is the picosecond
set clock_period 2778
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# ports are registered on the far side in the same clock domain
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk -max [expr {0.30 * $clock_period}] $data_inputs
set_input_delay -clock clk -min [expr {0.05 * $clock_period}] $data_inputs
set_output_delay -clock clk -max [expr {0.30 * $clock_period}] [all_outputs]
set_output_delay -clock clk -min [expr {0.05 * $clock_period}] [all_outputs]

# rst_n is asynchronous at the port and synchronized inside the block
set_false_path -from [get_ports rst_n]

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
