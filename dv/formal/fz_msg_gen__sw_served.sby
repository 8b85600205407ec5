# property: while a software send request waits at the head of its queue and 64 frames of other classes have been taken since it got there, no descriptor of the second or third class is taken, and the request is taken in every cycle in which no frame is taken and unsent and no Follow_Up descriptor is offered
[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -G CHECK=2 --top fz_msg_gen_formal fz_pkg.sv fz_util_pkg.sv fz_cpu_pkg.sv fz_fifo.sv fz_ram_1r1w.sv fz_msg_gen_csum.sv fz_msg_gen.sv fz_msg_gen_formal.sv
prep -top fz_msg_gen_formal

[files]
rtl/fz_pkg.sv
rtl/fz_util_pkg.sv
rtl/fz_cpu_pkg.sv
rtl/fz_fifo.sv
rtl/fz_ram_1r1w.sv
rtl/fz_msg_gen_csum.sv
rtl/fz_msg_gen.sv
dv/formal/fz_msg_gen_formal.sv
