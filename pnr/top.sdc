# 360 MHz DFI clock, which also clocks APB; ASAP7 time unit is the picosecond
set clock_period 2778
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# the controller, the PHY and the APB bridge hold their ends of every port in registers of clk, clocked
# when clk reaches this block's pin; 30% of the period covers their clock-to-output, the gates after it
# and the wire, and the minimum is a bare register of the fast corner with no wire
set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports {rst_n test_enable}]]
set_input_delay -clock clk -max [expr {0.30 * $clock_period}] $data_inputs
set_input_delay -clock clk -min [expr {0.02 * $clock_period}] $data_inputs

# an output must arrive 30% of the period before the far register's edge, for the wire and its setup, and
# stay until its hold time of 2% of the period has passed, with no credit for the wire
set_output_delay -clock clk -max [expr {0.30 * $clock_period}] [all_outputs]
set_output_delay -clock clk -min [expr {-0.02 * $clock_period}] [all_outputs]

# rst_n changes at any time and has one load, the first flip-flop of the reset synchronizer; a sample
# taken as it changes may be metastable and has a whole cycle to settle before the second flip-flop
# takes it, so the one path from the pin is not timed
set_false_path -from [get_ports rst_n]

# test_enable forces the clock gates open for scan and is held low in functional mode; scan shift runs at
# its own slower clock, which is not timed here
set_case_analysis 0 [get_ports test_enable]

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
