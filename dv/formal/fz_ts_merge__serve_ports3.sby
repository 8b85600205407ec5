# property: with three ports, an offered item is taken whenever the merged queue has room, and a waiting port is passed over by fewer items than there are ports
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -G NUM_PORTS=3 -D SYNTHESIS -D CHECK_SERVE fz_fifo.sv fz_ts_merge.sv fz_ts_merge_formal.sv --top fz_ts_merge_formal
prep -top fz_ts_merge_formal

[files]
rtl/fz_fifo.sv
rtl/fz_ts_merge.sv
dv/formal/fz_ts_merge_formal.sv
