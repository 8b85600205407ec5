# property: every word of a frame that has had no request when the word leaves is given out exactly as taken 12 cycles earlier, FCS included, for every input sequence, starts in consecutive cycles among them
# depth: 24 a word checked in step 24 entered in step 12, so every start, request and set decision it depends on (up to 11 frames started in a row, each taking, keeping, giving back or refused a set) lies inside the trace; frames sharing a set, as the two alternating sets once did, fail at step 15 in this harness, and the unbounded proof (abc pdr) had not ended after 10 minutes
[options]
mode bmc
depth 24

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
