# property: an order queue is never full when a notification is pushed into it (four entries, output queues of four)
[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D OUT_QUEUES -D QUEUE_LEMMAS -D CHECK_ROOM fz_pkg.sv fz_fifo.sv fz_ram_1p.sv fz_ts_pulse.sv fz_ts_merge.sv fz_ts_bank.sv fz_ts_bank_formal.sv --top fz_ts_bank_formal
prep -top fz_ts_bank_formal

[files]
rtl/fz_pkg.sv
rtl/fz_fifo.sv
rtl/fz_ram_1p.sv
rtl/fz_ts_pulse.sv
rtl/fz_ts_merge.sv
rtl/fz_ts_bank.sv
dv/formal/fz_ts_bank_formal.sv
