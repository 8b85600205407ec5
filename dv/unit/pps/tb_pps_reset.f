// ci sims: verilator,simulator
// dut: fz_pps
-y rtl
+libext+.sv
rtl/fz_pkg.sv
rtl/fz_util_pkg.sv
rtl/fz_sync.sv
rtl/fz_pps.sv
dv/unit/pps/tb_pps_reset.sv
