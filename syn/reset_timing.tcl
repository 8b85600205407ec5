# the reset is buffered by now, so it is timed as data from the clock tree on
unset_path_exceptions -from [get_ports i_rst_n]
