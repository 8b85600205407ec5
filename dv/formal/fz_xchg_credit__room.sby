# property: a Follow_Up deadline is never pushed into a full deadline queue, the queue holds one deadline per owed credit, and credits run out only at eight owed
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS fz_pkg.sv fz_xchg_pkg.sv fz_fifo.sv fz_xchg_credit.sv fz_xchg_credit_formal.sv --top fz_xchg_credit_formal
prep -top fz_xchg_credit_formal

[files]
rtl/fz_pkg.sv
rtl/fz_xchg_pkg.sv
rtl/fz_fifo.sv
rtl/fz_xchg_credit.sv
dv/formal/fz_xchg_credit_formal.sv
