// ci sims: verilator,simulator
// dut: fz_xchg_ctx
rtl/fz_pkg.sv
rtl/fz_util_pkg.sv
rtl/fz_xchg_pkg.sv
rtl/fz_ram_1r1w.sv
rtl/fz_fifo.sv
rtl/fz_xchg_ctx.sv
rtl/fz_xchg_resp.sv
dv/unit/xchg/tb_xchg_ctx.sv
