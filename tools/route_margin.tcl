# The route step takes HOLD_SLACK_MARGIN out of its environment before the hook after detailed
# routing runs, so the margin is kept here for that hook.
set ::routed_hold_margin $::env(HOLD_SLACK_MARGIN)
