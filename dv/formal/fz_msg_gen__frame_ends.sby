# property: every frame on the generated-frame stream ends with tlast within 64 beats: a beat offered after 63 beats of its frame were taken carries tlast, and no 65th beat is offered
[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -G CHECK=1 --top fz_msg_gen_formal fz_pkg.sv fz_util_pkg.sv fz_cpu_pkg.sv fz_fifo.sv fz_ram_1r1w.sv fz_msg_gen_csum.sv fz_msg_gen.sv fz_msg_gen_formal.sv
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
