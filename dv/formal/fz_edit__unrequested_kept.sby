# property: every word of a frame that has had no request when the word leaves is given out exactly as taken 12 cycles earlier, FCS included, while starts are at least 13 words apart
# depth: 40 with starts 13 words apart the third frame starts by cycle 27 in the slot of the first, so the checked words include the first frame, the second beside it and the third after its slot was reused
[options]
mode bmc
depth 40

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -G CHECK=2 --top fz_edit_formal fz_pkg.sv fz_util_pkg.sv fz_edit.sv fz_edit_frame.sv fz_edit_formal.sv
prep -top fz_edit_formal

[files]
rtl/fz_pkg.sv
rtl/fz_util_pkg.sv
rtl/fz_edit.sv
rtl/fz_edit_frame.sv
dv/formal/fz_edit_formal.sv
