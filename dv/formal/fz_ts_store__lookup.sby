# property: with one bank of four entries, a lookup's result reaches its own client by the sixth cycle after it is taken, a hit carries the entry stored under the looked-up port and key (symbolic port, key and entry), and a hit's read never meets an insert write of its bank
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -G NUM_PORTS=1 -D SYNTHESIS -D CHECK_LOOKUP fz_pkg.sv fz_fifo.sv fz_ram_1p.sv fz_ts_pulse.sv fz_ts_merge.sv fz_ts_bank.sv fz_ts_store.sv fz_ts_store_formal.sv --top fz_ts_store_formal
prep -top fz_ts_store_formal

[files]
rtl/fz_pkg.sv
rtl/fz_fifo.sv
rtl/fz_ram_1p.sv
rtl/fz_ts_pulse.sv
rtl/fz_ts_merge.sv
rtl/fz_ts_bank.sv
rtl/fz_ts_store.sv
dv/formal/fz_ts_store_formal.sv
