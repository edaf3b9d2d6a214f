+incdir+rtl
rtl/fmp_fifo.v
dv/sva/fmp_fifo_sva.sv
dv/unit/fifo/fmp_fifo_tb.sv
