// top: tb_wide_standin
// dut: fz_standin_wide_top
dv/top/selfcheck/wide_timescale.sv
rtl/fz_pkg.sv
dv/top/selfcheck/fz_standin_top.sv
dv/top/selfcheck/fz_standin_wide_top.sv
+incdir+dv/top
dv/top/fz_tb_util_pkg.sv
dv/top/fz_frame_pkg.sv
dv/top/fz_env_pkg.sv
dv/top/fz_wide_env_pkg.sv
dv/top/selfcheck/tb_wide_standin.sv
