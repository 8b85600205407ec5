# The flow's hold repair after the clock tree stops once its buffers reach a fifth of the cells,
# and the units' many registered inputs use that up before every path is mended. Hold is repaired
# again here with a larger budget, and the new buffers are legalized.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
