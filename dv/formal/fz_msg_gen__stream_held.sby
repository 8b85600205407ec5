# property: a beat offered on the generated-frame stream stays offered, with tdata, tkeep, tlast and tuser unchanged, until tready takes it
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -G CHECK=0 --top fz_msg_gen_formal fz_pkg.sv fz_util_pkg.sv fz_cpu_pkg.sv fz_fifo.sv fz_ram_1r1w.sv fz_msg_gen_csum.sv fz_msg_gen.sv fz_msg_gen_formal.sv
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
