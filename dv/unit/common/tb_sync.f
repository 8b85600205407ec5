rtl/fz_sync.sv
dv/unit/common/tb_sync.sv
