rtl/fz_pkg.sv
dv/top/fz_tb_util_pkg.sv
dv/top/fz_frame_pkg.sv
dv/top/fz_env_pkg.sv
dv/model/fz_model_pkg.sv
dv/top/tb_env.sv
