# After detailed routing, setup and hold are repaired again on extracted wires at both corners,
# because the repairs before it time estimated or globally routed wires.
repair_routed_timing -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -extract_args [list -ext_model_file $::env(RCX_RULES)]
