# 360 MHz, shared by the DFI and APB sides; ASAP7 time unit is the picosecond
set clock_period 2778

# clk, and free_clk of the oscillator tracker, whose clk is gated from it; a unit of logic alone
# (the microcode table) is timed against a virtual clock of the same period
set clock_ports [get_ports -quiet {clk free_clk}]
if {[llength $clock_ports] == 0} {
  create_clock -name clk -period $clock_period
}
foreach port $clock_ports {
  create_clock -name [get_name $port] -period $clock_period $port
}
# hold is checked at one edge, where the period jitter that fills most of the setup margin does
# not enter; the hold margin covers variation and coupling that the extracted timing does not see
set_clock_uncertainty -setup 50 [all_clocks]
set_clock_uncertainty -hold 20 [all_clocks]

# every other port, rst_n included, is a register of the same clock on the far side: the reset
# of a unit comes from the synchronizer in the top level, not from the pad
set reference_clock [lindex [all_clocks] 0]
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock $reference_clock -max [expr {0.30 * $clock_period}] $data_inputs
set_input_delay -clock $reference_clock -min [expr {0.05 * $clock_period}] $data_inputs
set_output_delay -clock $reference_clock -max [expr {0.30 * $clock_period}] [all_outputs]
set_output_delay -clock $reference_clock -min [expr {0.05 * $clock_period}] [all_outputs]

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
