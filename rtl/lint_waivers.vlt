`verilator_config

// The enable latch is the clock gate itself, open while clk is low.
lint_off -rule LATCH -file "*rtl/rsl_clkgate.v"
