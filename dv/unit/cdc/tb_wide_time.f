rtl/fz_pkg.sv
rtl/fz_sync.sv
rtl/fz_wide_time_acc.sv
rtl/fz_wide_time_value.sv
rtl/fz_wide_time.sv
dv/unit/cdc/fz_cdc_tb_pkg.sv
dv/unit/cdc/tb_wide_time.sv
