// top: tb_regs
// dut: fz_regs
-GNUM_PORTS=5
-GUSE_TC=0
-GUSE_P2P=0
-GUSE_IPV6=0
-f dv/unit/regs/tb_regs.f
