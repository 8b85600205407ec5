// ci sims: verilator,simulator
rtl/fz_pkg.sv
rtl/fz_regs_pkg.sv
rtl/fz_regs_config.sv
rtl/fz_regs_counters.sv
rtl/fz_regs.sv
dv/unit/regs/tb_regs.sv
