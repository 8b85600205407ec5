# PCS side on the left, MAC side on the right, CPU stream and register bus along the top
set_io_pin_constraint -region left:* -pin_names [get_ports {i_pcs_rx* o_pcs_tx*}]
set_io_pin_constraint -region right:* -pin_names [get_ports {o_mac_rx* i_mac_tx*}]
set_io_pin_constraint -region top:* -pin_names [get_ports {i_cpu_* o_cpu_* i_axil_* o_axil_* o_irq}]

# 1PPS and event pins together on the free edge, so that the 1PPS unit's synchronizer is placed
# next to them and their delay to it stays short
set_io_pin_constraint -region bottom:* -pin_names [get_ports {i_pps i_event* o_pps*}]
set_io_pin_constraint -group -pin_names [get_ports {i_pps i_event* o_pps*}]
