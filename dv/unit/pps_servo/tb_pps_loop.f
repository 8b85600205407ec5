// dut: fz_servo
// long:
// timeout: 5400
// timeout verilator full: 11760
// timeout simulator full: 6000
-y rtl
+libext+.sv
rtl/fz_pkg.sv
rtl/fz_util_pkg.sv
rtl/fz_sync.sv
rtl/fz_phc.sv
rtl/fz_pps.sv
rtl/fz_servo.sv
dv/top/fz_tb_util_pkg.sv
dv/unit/pps_servo/tb_pps_loop.sv
