rtl/fz_util_pkg.sv
dv/unit/common/tb_util.sv
