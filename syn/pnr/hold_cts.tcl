# Hold repair after the clock tree, with a larger buffer budget

# Repair with the stock margins, but let the buffers reach HOLD_BUFFER_PERCENT of the
# instances. A block whose inputs go straight to RAM macros needs several hold buffers on
# every input bit, more than the default 20% of its few instances.
estimate_parasitics -placement
repair_timing -setup_margin $::env(SETUP_SLACK_MARGIN) -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -repair_tns $::env(TNS_END_PERCENT) -max_buffer_percent $::env(HOLD_BUFFER_PERCENT) -verbose

# Legalize the hold buffers as the stock step does
detailed_placement
check_placement -verbose
