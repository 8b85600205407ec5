// dut: fz_ram_1p
rtl/fz_ram_1p.sv
rtl/fz_ram_1r1w.sv
dv/unit/common/tb_ram.sv
