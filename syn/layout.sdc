# times in picoseconds, as the ASAP7 libraries give them
set clock_period 3200
set port_delay_max [expr {0.2 * $clock_period}]
set port_delay_min 0

# Every input is driven by a register of a neighbouring unit on the same clock tree, so it cannot
# change before that tree's insertion delay (about 220 ps at the slow corner here) plus a
# clock-to-output delay. Hold on the inputs is checked against that earliest change.
set input_delay_min 250

create_clock -name clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks clk]

# the reset is buffered by now, so it is timed like any other data input
set data_inputs [all_inputs -no_clocks]

set_input_delay -max $port_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $port_delay_max -clock clk [all_outputs]
set_output_delay -min $port_delay_min -clock clk [all_outputs]

set_load 2 [all_outputs]

# The 1PPS and event inputs are asynchronous and enter through a two-flop synchronizer, so their
# first flop has no timed path. Only the units that own these ports get the exception.
set async_inputs [get_ports -quiet {i_pps i_event[*]}]
if {[llength $async_inputs] > 0} {
  set_false_path -from $async_inputs
}
