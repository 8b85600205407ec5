+define+FZ_DUT=fz_standin_top
+define+FZ_NO_TIME_BUS
+incdir+dv/top
rtl/fz_pkg.sv
dv/top/selfcheck/fz_standin_top.sv
dv/top/fz_tb_util_pkg.sv
dv/top/fz_frame_pkg.sv
dv/top/fz_env_pkg.sv
dv/model/fz_model_pkg.sv
dv/top/fz_top_env_pkg.sv
dv/top/fz_regmap_pkg.sv
dv/top/fz_cover_pkg.sv
dv/top/tb_reset.sv
