`verilator_config

// package constants and functions serve several units, and a build need not use every one
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"

// event messages are told apart by the two upper bits of messageType alone
lint_off -rule UNUSEDSIGNAL -file "*/fz_pkg.sv" -match "*'msg_type'*"

// accesses are word aligned and every access is allowed, so the low address bits and prot are unused
lint_off -rule UNUSEDSIGNAL -file "*/fz_regs.sv" -match "*'i_axil_awaddr'[1:0]*"
lint_off -rule UNUSEDSIGNAL -file "*/fz_regs.sv" -match "*'i_axil_araddr'[1:0]*"
lint_off -rule UNUSEDSIGNAL -file "*/fz_regs.sv" -match "*'i_axil_awprot'*"
lint_off -rule UNUSEDSIGNAL -file "*/fz_regs.sv" -match "*'i_axil_arprot'*"

// every unit takes the whole configuration and time bus and reads only the fields it uses
lint_off -rule UNUSEDSIGNAL -file "*" -match "*'i_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*" -match "*'i_time_bus'*"
