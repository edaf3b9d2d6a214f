// the netlist carries no defines, and the testbench's reference models read them from the
// compilation unit
`include "fmp_defs.vh"
`include "fmp_regs.vh"
