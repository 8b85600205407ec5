// ci sims: verilator,simulator
// dut: fz_edit
rtl/fz_pkg.sv
rtl/fz_util_pkg.sv
rtl/fz_edit_frame.sv
rtl/fz_edit.sv
dv/unit/edit/tb_edit_wide.sv
