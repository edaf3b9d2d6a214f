+incdir+rtl
rtl/fmp_clock_gate.v
dv/unit/clock_gate/tb_clock_gate.sv
