// top: tb_cdc_fifo
// dut: fz_cdc_fifo
+define+FZ_CDC_BOTH_READ_FIRST
-f dv/unit/cdc/tb_cdc_fifo.f
