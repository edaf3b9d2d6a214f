`verilator_config

// the testbench is left without line points; the report counts rtl/*.v only
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/tests/*"
coverage_off -file "*dv/models/*"
coverage_off -file "*dv/ref/*"
coverage_off -file "*dv/unit/*"
