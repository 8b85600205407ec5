# property: bvalid and rvalid stay high with bresp and rresp unchanged until bready or rready takes them
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -G CHECK=1 --top fz_regs_formal fz_pkg.sv fz_util_pkg.sv fz_cpu_pkg.sv fz_regs_pkg.sv fz_regs.sv fz_regs_config.sv fz_regs_counters.sv fz_regs_formal.sv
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
