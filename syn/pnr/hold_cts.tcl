# Hold repair after the clock tree, with a larger buffer budget

# Repair with the stock margins, but let the buffers reach HOLD_BUFFER_PERCENT of the
# instances. A slice buffer bank has few instances beside its macros, and each of its
# 400 input bits needs 100 to 160 ps of hold delay at BC, far past the default 20%.
estimate_parasitics -placement
repair_timing -setup_margin $::env(SETUP_SLACK_MARGIN) -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -repair_tns $::env(TNS_END_PERCENT) -max_buffer_percent $::env(HOLD_BUFFER_PERCENT) -verbose

# Legalize the hold buffers as the stock step does
detailed_placement
check_placement -verbose
