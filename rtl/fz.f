// default build, every option in
-y rtl
+libext+.sv
rtl/fz_pkg.sv
rtl/fz_util_pkg.sv
rtl/fz_cpu_pkg.sv
rtl/fz_regs_pkg.sv
rtl/fz_xchg_pkg.sv
rtl/fz_p2p_pkg.sv
rtl/fz_sync.sv
rtl/fz_ram_1p.sv
rtl/fz_ram_1r1w.sv
rtl/fz_fifo.sv
rtl/fz_cdc_fifo.sv
rtl/fz_cdc_hold.sv
rtl/fz_phc.sv
rtl/fz_wide_time_acc.sv
rtl/fz_wide_time_value.sv
rtl/fz_wide_time.sv
rtl/fz_rx_shim.sv
rtl/fz_tx_shim.sv
rtl/fz_ts_store.sv
rtl/fz_msg_rx.sv
rtl/fz_msg_gen.sv
rtl/fz_xchg.sv
rtl/fz_p2p.sv
rtl/fz_servo.sv
rtl/fz_pps.sv
rtl/fz_regs.sv
rtl/fz_top.sv
