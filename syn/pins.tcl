# PCS side on the left, MAC side on the right, CPU stream and register bus along the top
set_io_pin_constraint -region left:* -pin_names [get_ports {i_pcs_rx* o_pcs_tx*}]
set_io_pin_constraint -region right:* -pin_names [get_ports {o_mac_rx* i_mac_tx*}]
set_io_pin_constraint -region top:* -pin_names [get_ports {i_cpu_* o_cpu_* i_axil_* o_axil_* o_irq}]
