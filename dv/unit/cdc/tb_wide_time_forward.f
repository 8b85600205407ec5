// top: tb_wide_time
// dut: fz_wide_time
+define+FZ_WIDE_FORWARD_STEPS
-f dv/unit/cdc/tb_wide_time.f
