// sims: simulator
// top: tb_line_rate
+outdir=build/top/builds/tb_ports2_line_rate
-GNUM_PORTS=2
-f rtl/fz.f
+incdir+dv/top
dv/top/fz_tb_util_pkg.sv
dv/top/fz_frame_pkg.sv
dv/top/fz_env_pkg.sv
dv/model/fz_model_pkg.sv
dv/top/fz_top_env_pkg.sv
dv/top/tb_line_rate.sv
