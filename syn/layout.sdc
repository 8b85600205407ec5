# times in picoseconds, as the ASAP7 libraries give them
set clock_period 3200
set port_delay_max [expr {0.2 * $clock_period}]
set port_delay_min 0

create_clock -name clk -period $clock_period [get_ports i_clk]

# The ports face registers of the switch that sit on the same clock tree, so they are timed
# against a virtual copy of the clock whose latency the router keeps equal to this block's tree.
create_clock -name clk_ports -period $clock_period

# Setup keeps 50 ps for the jitter of the clock source and the error of the extracted wires.
# Launch and capture of a hold check share one edge, where the jitter cancels, so hold keeps
# 20 ps for the extraction error and the spread between the corners' trees.
set_clock_uncertainty -setup 50 [get_clocks {clk clk_ports}]
set_clock_uncertainty -hold 20 [get_clocks {clk clk_ports}]

set data_inputs [all_inputs -no_clocks]

set_input_delay -max $port_delay_max -clock clk_ports $data_inputs
set_input_delay -min $port_delay_min -clock clk_ports $data_inputs
set_output_delay -max $port_delay_max -clock clk_ports [all_outputs]
set_output_delay -min $port_delay_min -clock clk_ports [all_outputs]

set_load 2 [all_outputs]

# The reset reaches every register on one net until placement buffers it, which would hide every
# data path. reset_timing.tcl takes this exception back before the clock tree is built.
set_false_path -from [get_ports i_rst_n]

# The 1PPS and event inputs are asynchronous and enter through a two-flop synchronizer, so their
# first flop has no timed path.
set_false_path -from [get_ports {i_pps i_event[*]}]
