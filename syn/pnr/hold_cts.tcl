# Hold repair after the clock tree, with a larger buffer budget

# Repair with the stock margins, in up to four rounds of HOLD_BUFFER_PERCENT of the
# instances each. A slice buffer bank or the alpha group buffer has few instances beside
# its macros, and each input bit that writes a macro needs about 100 to 160 ps of hold
# delay at BC, far past the default 20%. The
# repair stops a round with an error when it reaches its buffer count, so each round is
# caught and the next one starts from the larger instance count.
estimate_parasitics -placement
for {set round 1} {$round <= 4} {incr round} {
  set failed [catch {
    repair_timing -setup_margin $::env(SETUP_SLACK_MARGIN) -hold_margin $::env(HOLD_SLACK_MARGIN) \
      -repair_tns $::env(TNS_END_PERCENT) -max_buffer_percent $::env(HOLD_BUFFER_PERCENT) -verbose
  } message]
  if { !$failed } {
    break
  }
  puts "hold_cts: round $round stopped: $message"
  if { $round == 4 } {
    error "hold_cts: hold not repaired after four rounds"
  }
}

# Legalize the hold buffers as the stock step does
detailed_placement
check_placement -verbose
