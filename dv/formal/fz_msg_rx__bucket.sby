# property: on every port, the frames that pass the token bucket in any window of cycles, since the last reset or lowering of rate_burst, are at most rate_burst plus the tokens of the window's earlier cycles, with the parser and the software queue cut to free outputs
[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -G CHECK=0 --top fz_msg_rx_formal --blackboxed-module fz_msg_rx_parse --blackboxed-module fz_msg_rx_swq --blackboxed-module fz_ram_1r1w fz_pkg.sv fz_util_pkg.sv fz_cpu_pkg.sv fz_fifo.sv fz_ram_1r1w.sv fz_macro_boxes.sv fz_msg_rx_parse.sv fz_msg_rx_swq.sv fz_msg_rx.sv fz_msg_rx_formal.sv
cutpoint -blackbox
prep -top fz_msg_rx_formal

[files]
rtl/fz_pkg.sv
rtl/fz_util_pkg.sv
rtl/fz_cpu_pkg.sv
rtl/fz_fifo.sv
rtl/fz_ram_1r1w.sv
dv/formal/fz_macro_boxes.sv
rtl/fz_msg_rx_parse.sv
rtl/fz_msg_rx_swq.sv
rtl/fz_msg_rx.sv
dv/formal/fz_msg_rx_formal.sv
