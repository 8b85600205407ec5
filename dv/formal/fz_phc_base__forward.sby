# property: with no set-time or step in the last SETTLE cycles, the time base moves forward every cycle
[options]
mode bmc
depth 30

[engines]
smtbmc boolector

[script]
read_slang -G CHECK=1 --top fz_phc_base_formal fz_pkg.sv fz_phc_base.sv fz_phc_base_formal.sv
prep -top fz_phc_base_formal

[files]
rtl/fz_pkg.sv
rtl/fz_phc_base.sv
dv/formal/fz_phc_base_formal.sv
