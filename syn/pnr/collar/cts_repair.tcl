# Timing repair after the clock tree of the collar

# Allow a hold buffer for every port. Nearly every input of the collar needs
# one, which is more than the fifth of the cells that repair_timing allows
# by default, so the flow's own repair at this step is skipped.
estimate_parasitics -placement
repair_timing -setup_margin $::env(SETUP_SLACK_MARGIN) -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -repair_tns $::env(TNS_END_PERCENT) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
