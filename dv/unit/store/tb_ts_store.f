// ci sims: verilator,simulator
// params verilator: -GNUM_PORTS=4
// dut: fz_ts_store
rtl/fz_pkg.sv
rtl/fz_fifo.sv
rtl/fz_ram_1p.sv
rtl/fz_ts_pulse.sv
rtl/fz_ts_merge.sv
rtl/fz_ts_bank.sv
rtl/fz_ts_store.sv
dv/unit/store/tb_ts_store.sv
