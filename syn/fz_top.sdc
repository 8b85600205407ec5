# times in picoseconds, as the ASAP7 libraries give them
set clock_period 3200
set port_delay_max [expr {0.2 * $clock_period}]
set port_delay_min 0

create_clock -name clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks clk]

set data_inputs [all_inputs -no_clocks]

set_input_delay -max $port_delay_max -clock clk $data_inputs
set_input_delay -min $port_delay_min -clock clk $data_inputs
set_output_delay -max $port_delay_max -clock clk [all_outputs]
set_output_delay -min $port_delay_min -clock clk [all_outputs]

set_load 2 [all_outputs]

# the 1pps and event inputs come from another clock domain and pass a two-flop synchronizer
set_false_path -from [get_ports {i_pps i_event[*]}]

# the reset tree is buffered at placement, so before then its fanout would hide every data path
set_false_path -from [get_ports i_rst_n]
