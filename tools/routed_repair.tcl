# After detailed routing, setup and hold are repaired again on extracted wires at both corners,
# because the repairs before it time estimated or globally routed wires.
repair_routed_timing -hold_margin $::routed_hold_margin \
  -extract_args [list -ext_model_file $::env(RCX_RULES)]

# The repair routes again, so the router's report is written anew from the wires it leaves.
drt::check_drc -output_file $::env(REPORTS_DIR)/5_route_drc.rpt
