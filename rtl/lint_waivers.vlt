`verilator_config

// The enable latch is the clock gate itself, open while clk is low.
lint_off -rule LATCH -file "*rtl/rsl_clkgate.v"

// Shared constants are included whole, and each module uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/rsl_defs.vh"

// AXI4-Lite protection is ignored because every access is allowed.
lint_off -rule UNUSEDSIGNAL -file "*rtl/rsl_csr.v" -match "*'s_axil_a?prot'*"

// Registers are whole words, so the byte offset within a word is ignored.
lint_off -rule UNUSEDSIGNAL -file "*rtl/rsl_csr.v" -match "*'s_axil_a?addr'?1:0?*"
