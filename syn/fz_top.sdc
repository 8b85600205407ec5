# times in picoseconds, as the ASAP7 libraries give them
set clock_period 3200
set port_delay_max [expr {0.2 * $clock_period}]
set port_delay_min 0

create_clock -name clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks clk]

# The 1PPS and event inputs are asynchronous, so no clock launches them and they get no input delay.
set async_inputs [get_ports {i_pps i_event[*]}]
set async_names [list]
foreach port $async_inputs {
  lappend async_names [get_full_name $port]
}
set data_inputs [list]
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ni $async_names} {
    lappend data_inputs $port
  }
}

set_input_delay -max $port_delay_max -clock clk $data_inputs
set_input_delay -min $port_delay_min -clock clk $data_inputs
set_output_delay -max $port_delay_max -clock clk [all_outputs]
set_output_delay -min $port_delay_min -clock clk [all_outputs]

set_load 2 [all_outputs]

# The delay from a 1PPS or event pin to the first flop of its synchronizer adds to the timestamp of
# every edge, so it is bounded as a data path alone, without the clock's latency, and the Pulse per
# second chapter states the laid-out figure that pps_in_delay must include. Hold is not checked,
# because the edge has no clock to hold against.
set async_input_delay_max 100
set_max_delay $async_input_delay_max -ignore_clock_latency -from $async_inputs
set_false_path -hold -from $async_inputs

# the reset tree is buffered at placement, so before then its fanout would hide every data path
set_false_path -from [get_ports i_rst_n]
