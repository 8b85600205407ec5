# property: every item leaves after exactly the items pushed before it, with its own data
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -G DEPTH=3 -D SYNTHESIS -D CHECK_ORDER fz_fifo.sv fz_fifo_formal.sv --top fz_fifo_formal
prep -top fz_fifo_formal

[files]
rtl/fz_fifo.sv
dv/formal/fz_fifo_formal.sv
