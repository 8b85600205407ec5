-f rtl/fz_ports4.f
+incdir+dv/top
dv/top/fz_tb_util_pkg.sv
dv/top/fz_frame_pkg.sv
dv/top/fz_env_pkg.sv
dv/model/fz_model_pkg.sv
dv/top/fz_top_env_pkg.sv
dv/top/fz_regmap_pkg.sv
dv/top/fz_cover_pkg.sv
dv/top/fz_partner_pkg.sv
dv/top/tb_servo_busy.sv
