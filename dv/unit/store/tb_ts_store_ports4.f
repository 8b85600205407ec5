// top: tb_ts_store
// dut: fz_ts_store
-GNUM_PORTS=4
-f dv/unit/store/tb_ts_store.f
