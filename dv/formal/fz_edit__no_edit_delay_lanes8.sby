# property: at 8 lanes, with no request the edit engine gives out every word it takes exactly 12 cycles later, unchanged, starts in lane 0 and in lane 4 among them
# depth: 28 as at 4 lanes, the output word depends only on the 12 words in the line, and with no request the slots, selects, difference and CRC keep their reset values, so 28 steps check two full passes of the line after reset
[options]
mode bmc
depth 28

[engines]
smtbmc boolector

[script]
read_slang -D SYNTHESIS -G LANES=8 -G CHECK=0 --top fz_edit_formal fz_pkg.sv fz_util_pkg.sv fz_edit.sv fz_edit_frame.sv fz_edit_formal.sv
prep -top fz_edit_formal

[files]
rtl/fz_pkg.sv
rtl/fz_util_pkg.sv
rtl/fz_edit.sv
rtl/fz_edit_frame.sv
dv/formal/fz_edit_formal.sv
