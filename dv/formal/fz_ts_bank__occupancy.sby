# property: the occupancy output equals the number of entries stored, taken or held one cycle earlier
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D CHECK_OCCUPANCY fz_pkg.sv fz_fifo.sv fz_ram_1p.sv fz_ts_pulse.sv fz_ts_bank.sv fz_ts_bank_formal.sv --top fz_ts_bank_formal
prep -top fz_ts_bank_formal

[files]
rtl/fz_pkg.sv
rtl/fz_fifo.sv
rtl/fz_ram_1p.sv
rtl/fz_ts_pulse.sv
rtl/fz_ts_bank.sv
dv/formal/fz_ts_bank_formal.sv
