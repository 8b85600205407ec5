# property: the nanoseconds of the time base stay below 10^9 whatever commands arrive
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -G CHECK=0 --top fz_phc_base_formal fz_pkg.sv fz_phc_base.sv fz_phc_base_formal.sv
prep -top fz_phc_base_formal

[files]
rtl/fz_pkg.sv
rtl/fz_phc_base.sv
dv/formal/fz_phc_base_formal.sv
