# property: ready is low exactly while the queue holds DEPTH items, and the count output is the occupancy
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D CHECK_READY fz_fifo.sv fz_fifo_formal.sv --top fz_fifo_formal
prep -top fz_fifo_formal

[files]
rtl/fz_fifo.sv
dv/formal/fz_fifo_formal.sv
