# property: rdata and rresp stay unchanged while rvalid is high and rready low, with the read multiplexer output exec_data cut to a free value
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -G CHECK=3 --top fz_regs_formal fz_pkg.sv fz_util_pkg.sv fz_cpu_pkg.sv fz_regs_pkg.sv fz_regs.sv fz_regs_config.sv fz_regs_counters.sv fz_regs_formal.sv
cutpoint w:u_dut.exec_data
prep -top fz_regs_formal

[files]
rtl/fz_pkg.sv
rtl/fz_util_pkg.sv
rtl/fz_cpu_pkg.sv
rtl/fz_regs_pkg.sv
rtl/fz_regs.sv
rtl/fz_regs_config.sv
rtl/fz_regs_counters.sv
dv/formal/fz_regs_formal.sv
