# property: every pending entry has exactly one place in its order queue, port stage or output queue, or is released in the cycle after its notification is taken, and each destination takes its notifications in insert order (four entries, output queues of four)
[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D OUT_QUEUES -D QUEUE_LEMMAS -D CHECK_PLACE fz_pkg.sv fz_fifo.sv fz_ram_1p.sv fz_ts_pulse.sv fz_ts_merge.sv fz_ts_bank.sv fz_ts_bank_formal.sv --top fz_ts_bank_formal
prep -top fz_ts_bank_formal

[files]
rtl/fz_pkg.sv
rtl/fz_fifo.sv
rtl/fz_ram_1p.sv
rtl/fz_ts_pulse.sv
rtl/fz_ts_merge.sv
rtl/fz_ts_bank.sv
dv/formal/fz_ts_bank_formal.sv
