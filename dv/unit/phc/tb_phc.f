// ci sims: verilator,simulator
// dut: fz_phc
rtl/fz_pkg.sv
rtl/fz_phc_base.sv
rtl/fz_phc.sv
dv/unit/phc/tb_phc.sv
