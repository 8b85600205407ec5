// top: tb_pps_reset
// dut: fz_pps
// ci sims: verilator,simulator
+define+PPS_DRIVE_AT_RISE
-f dv/unit/pps/tb_pps_reset.f
