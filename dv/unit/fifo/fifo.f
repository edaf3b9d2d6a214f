+incdir+../../../rtl
../../../rtl/fmp_fifo.v
../../sva/fmp_fifo_sva.sv
fmp_fifo_tb.sv
