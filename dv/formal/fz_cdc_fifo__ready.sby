# property: with both clocks free and no reset after the first, write ready is low exactly while the write side counts DEPTH entries more than the reads seen two write edges later, from the end of the first flush, and read valid is high exactly while an entry accepted two read edges earlier is waiting
# depth: 40 steps of the global clock, about 20 rising edges of each clock at most: the first flush and the FIFO filled to full and drained after it; a complete proof did not finish within the 300 s limit
[options]
mode bmc
depth 40
multiclock on

[engines]
smtbmc yices

[script]
read_verilog -sv -formal fz_formal_cells.v
read_slang -D SYNTHESIS -D CHECK_READY fz_pkg.sv fz_sync.sv fz_cdc_fifo.sv fz_cdc_fifo_formal.sv --top fz_cdc_fifo_formal
prep -top fz_cdc_fifo_formal

[files]
dv/formal/fz_formal_cells.v
rtl/fz_pkg.sv
rtl/fz_sync.sv
rtl/fz_cdc_fifo.sv
dv/formal/fz_cdc_fifo_formal.sv
