// top: tb_p2p_store
// dut: fz_p2p
rtl/fz_pkg.sv
rtl/fz_p2p_pkg.sv
rtl/fz_ram_1r1w.sv
rtl/fz_fifo.sv
rtl/fz_p2p_req.sv
rtl/fz_p2p_resp.sv
rtl/fz_p2p_delay.sv
rtl/fz_p2p.sv
dv/unit/p2p/tb_p2p_store.sv
