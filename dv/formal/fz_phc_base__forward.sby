# property: with no set-time or step in the last 12 cycles, the time base moves forward every cycle
# depth: 30 a set-time in cycle 1 can put the accumulator at any time, it reaches o_time by cycle 11 (four command stages, the offset stage, four load stages and the skew), and the 16 checked cycles from 14 on see every rate and slew command given from cycle 2 reach the output, whose deepest path from a command is 11 cycles
[options]
mode bmc
depth 30

[engines]
smtbmc boolector

[script]
read_slang -D SYNTHESIS -G CHECK=1 --top fz_phc_base_formal fz_pkg.sv fz_phc_base.sv fz_phc_base_formal.sv
prep -top fz_phc_base_formal

[files]
rtl/fz_pkg.sv
rtl/fz_phc_base.sv
dv/formal/fz_phc_base_formal.sv
