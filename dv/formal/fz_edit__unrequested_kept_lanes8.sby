# property: at 8 lanes, every word of a frame that has had no request when the word leaves is given out exactly as taken 12 cycles earlier, FCS included, for every input sequence, with a word that ends one frame in lanes 0 to 3 and starts the next in lane 4 counted as the older frame's
# depth: 24 a word checked in step 24 entered in step 12, so every start, request and set decision it depends on lies inside the trace, as at 4 lanes with three sets in place of two
[options]
mode bmc
depth 24

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -G LANES=8 -G CHECK=2 --top fz_edit_formal fz_pkg.sv fz_util_pkg.sv fz_edit.sv fz_edit_frame.sv fz_edit_formal.sv
prep -top fz_edit_formal

[files]
rtl/fz_pkg.sv
rtl/fz_util_pkg.sv
rtl/fz_edit.sv
rtl/fz_edit_frame.sv
dv/formal/fz_edit_formal.sv
