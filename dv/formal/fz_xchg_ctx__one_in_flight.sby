# property: no two read-modify-writes of one context are in flight together, and every read of a context returns the row last written to it (no lost update)
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D CHECK_ONE_IN_FLIGHT fz_pkg.sv fz_xchg_pkg.sv fz_ram_1r1w.sv fz_xchg_ctx.sv fz_xchg_ctx_formal.sv --top fz_xchg_ctx_formal
prep -top fz_xchg_ctx_formal

[files]
rtl/fz_pkg.sv
rtl/fz_xchg_pkg.sv
rtl/fz_xchg_ctx.sv
rtl/fz_ram_1r1w.sv
dv/formal/fz_xchg_ctx_formal.sv
