# property: items of every port leave the merged queue once each, with their data, in the order they were taken
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D CHECK_ORDER fz_fifo.sv fz_ts_merge.sv fz_ts_merge_formal.sv --top fz_ts_merge_formal
prep -top fz_ts_merge_formal

[files]
rtl/fz_fifo.sv
rtl/fz_ts_merge.sv
dv/formal/fz_ts_merge_formal.sv
