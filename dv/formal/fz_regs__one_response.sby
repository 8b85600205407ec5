# property: every write address with its data and every read address taken on AXI4-Lite is answered exactly once, and a whole request waits at most two cycles for its response once no earlier response of its kind is outstanding
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -G CHECK=0 --top fz_regs_formal fz_pkg.sv fz_util_pkg.sv fz_cpu_pkg.sv fz_regs_pkg.sv fz_regs.sv fz_regs_config.sv fz_regs_counters.sv fz_regs_formal.sv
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
