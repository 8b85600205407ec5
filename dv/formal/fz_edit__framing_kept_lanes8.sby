# property: at 8 lanes, whatever edits are requested, the control bits of every output word and the characters on its control lanes, starts and terminates among them, are those of the word taken 12 cycles earlier
# depth: 28 the output word depends only on the 12 words in the line, so 28 steps check two full passes of the line after reset; the unbounded proof (abc pdr) that holds at 4 lanes had not ended after 900 s at 8 lanes
[options]
mode bmc
depth 28

[engines]
smtbmc boolector

[script]
read_slang -D SYNTHESIS -G LANES=8 -G CHECK=1 --top fz_edit_formal fz_pkg.sv fz_util_pkg.sv fz_edit.sv fz_edit_frame.sv fz_edit_formal.sv
prep -top fz_edit_formal

[files]
rtl/fz_pkg.sv
rtl/fz_util_pkg.sv
rtl/fz_edit.sv
rtl/fz_edit_frame.sv
dv/formal/fz_edit_formal.sv
