# property: with both clocks free within a factor of two and each side reset at any time, every entry leaves once, with its own data, after the entries accepted before it, and none accepted before a reset of either side leaves after the flush; the synchronizers resolve a changing bit either way, and a Gray pointer (three bits at DEPTH 4) changes one bit at a time or is cleared
# depth: 40 steps of the global clock, about 20 rising edges of each clock at most: the first reset, a reset of either side during or after its flush, and entries on both sides of it; a complete proof did not finish within the 300 s limit
[options]
mode bmc
depth 40
multiclock on

[engines]
smtbmc yices

[script]
read_verilog -sv -formal fz_formal_cells.v
read_slang -D SYNTHESIS -D CHECK_ORDER -D FZ_FORMAL_GRAY_WIDTH=3 fz_pkg.sv fz_sync_formal.sv fz_cdc_fifo.sv fz_cdc_fifo_formal.sv --top fz_cdc_fifo_formal
prep -top fz_cdc_fifo_formal

[files]
rtl/fz_pkg.sv
rtl/fz_cdc_fifo.sv
dv/formal/fz_formal_cells.v
dv/formal/fz_sync_formal.sv
dv/formal/fz_cdc_fifo_formal.sv
