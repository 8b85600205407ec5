# property: whatever edits are requested, the control bits of every output word and the characters on its control lanes, starts and terminates among them, are those of the word taken 12 cycles earlier
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -G CHECK=1 --top fz_edit_formal fz_pkg.sv fz_util_pkg.sv fz_edit.sv fz_edit_frame.sv fz_edit_formal.sv
prep -top fz_edit_formal

[files]
rtl/fz_pkg.sv
rtl/fz_util_pkg.sv
rtl/fz_edit.sv
rtl/fz_edit_frame.sv
dv/formal/fz_edit_formal.sv
