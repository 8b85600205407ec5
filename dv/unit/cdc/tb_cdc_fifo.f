// ci sims: verilator,simulator
rtl/fz_pkg.sv
rtl/fz_sync.sv
rtl/fz_cdc_fifo.sv
dv/unit/cdc/fz_cdc_tb_pkg.sv
dv/unit/cdc/tb_cdc_fifo.sv
