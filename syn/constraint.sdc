# Rossland-VENC timing constraints

# Clock at 360 MHz, in picoseconds. The period is rounded down to a whole picosecond
# (360.2 MHz), so that the traced clips can be written in picoseconds.
set clock_period 2776
create_clock -name clk -period $clock_period [get_ports clk]

# Hold is checked against the same clock edge, so its uncertainty leaves out the period
# jitter that setup carries. With 50 ps on hold as well, 4,372 endpoints of rsl_qsearch
# were inside the 20 ps repair margin after the clock tree, and hold repair stopped at its
# buffer limit.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# A sub-module taken on its own may have a gated clock input (gclk) whose gate sits in
# its parent unit. It is given the same period and phase as clk, so that the flops and
# macros behind it are timed and get a clock tree.
set gated_clock [get_ports -quiet gclk]
if { [llength $gated_clock] > 0 } {
  create_clock -name gclk -period $clock_period $gated_clock
  set_clock_uncertainty -setup 50 [get_clocks gclk]
  set_clock_uncertainty -hold 20 [get_clocks gclk]
}

# Port budgets as a share of the period. Every port of a unit meets a register of a
# neighbouring unit on the same clock, so the maximum delays split the period between
# the two units. For hold, each side is given one boundary time: an output must not
# change earlier than 5% of the period (139 ps) after the clock edge at the root, and an
# input is repaired for data that arrive that early. The two budgets then compose at the
# BC corner whatever the two units' insertion delays are. 139 ps lies between the BC
# insertion delays of the shallowest trees (about 40 ps) and the deepest (about 380 ps)
# plus a clock-to-output delay, so both sides share the hold repair.
set input_max [expr {0.30 * $clock_period}]
set input_min [expr {0.05 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]
set output_min [expr {-0.05 * $clock_period}]

set data_inputs [delete_from_list [all_inputs] [get_ports -quiet {clk gclk}]]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# Output load and input drive
set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
