# property: every stored entry stays valid with its key and data until it leaves by exactly one of a lookup hit (then read once), aging or a flush; an entry with a pending notification does not age and, once freed, is held until the one release of its index
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D KEY_LEMMAS -D CHECK_OWNER fz_pkg.sv fz_fifo.sv fz_ram_1p.sv fz_ts_pulse.sv fz_ts_bank.sv fz_ts_bank_formal.sv --top fz_ts_bank_formal
prep -top fz_ts_bank_formal

[files]
rtl/fz_pkg.sv
rtl/fz_fifo.sv
rtl/fz_ram_1p.sv
rtl/fz_ts_pulse.sv
rtl/fz_ts_bank.sv
dv/formal/fz_ts_bank_formal.sv
