# Hold repair of rsl_fetch after its clock tree

# The gated register tree of rsl_fetch is about 800 ps deep at WC, so every input
# that feeds a gated flop needs hold delay, and repair at the default budget of
# 20% of the instances stops short. Repair with a larger buffer budget instead.
# The clock, the SDC and the margins stay as for every other block.
estimate_parasitics -placement
repair_timing -setup_margin $::env(SETUP_SLACK_MARGIN) -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -repair_tns $::env(TNS_END_PERCENT) -max_buffer_percent 35 -verbose

# Legalize the hold buffers as the stock step does
detailed_placement
check_placement -verbose
