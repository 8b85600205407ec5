// ci sims: verilator,simulator
rtl/fz_ram_1r1w.sv
rtl/fz_fifo.sv
dv/unit/common/tb_fifo.sv
