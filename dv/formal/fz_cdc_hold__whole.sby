# property: with both clocks free and each side reset at any time, every value on the destination output was the source input at a source edge, never a mix of two, or the reset value before the first; the synchronizers resolve a changing bit either way
[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_verilog -sv -formal fz_formal_cells.v
read_slang -D SYNTHESIS fz_pkg.sv fz_sync_formal.sv fz_cdc_hold.sv fz_cdc_hold_formal.sv --top fz_cdc_hold_formal
prep -top fz_cdc_hold_formal

[files]
rtl/fz_pkg.sv
rtl/fz_cdc_hold.sv
dv/formal/fz_formal_cells.v
dv/formal/fz_sync_formal.sv
dv/formal/fz_cdc_hold_formal.sv
