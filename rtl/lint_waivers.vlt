`verilator_config

// The enable latch is the clock gate itself, open while clk is low.
lint_off -rule LATCH -file "*rtl/rsl_clkgate.v"

// Shared constants are included whole, and Verilator drops a file pattern on a header included twice.
lint_off -rule UNUSEDPARAM

// AXI4-Lite protection is ignored because every access is allowed.
lint_off -rule UNUSEDSIGNAL -file "*rtl/rsl_csr.v" -match "*'s_axil_a?prot'*"

// Registers are whole words, so the byte offset within a word is ignored.
lint_off -rule UNUSEDSIGNAL -file "*rtl/rsl_csr_regs.v" -match "*'s_axil_a?addr'?1:0?*"

// The pack's slice number and the slice tags of the coders are compared by the bound checker only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/rsl_pack.v" -match "*'s_word_slice'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rsl_pack.v" -match "*'s_alpha_slice'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rsl_pack.v" -match "*'slice_reg'*"

// Only bit 1 of BRESP tells an error apart, and the write master uses one ID.
lint_off -rule UNUSEDSIGNAL -file "*rtl/rsl_pack_wr.v" -match "*'m_axi_bresp'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rsl_pack_wr.v" -match "*'m_axi_bid'*"

// Room in the write master's FIFOs is reserved before the AW is loaded, so their own flags are unused.
lint_off -rule UNUSEDSIGNAL -file "*rtl/rsl_pack_wr.v" -match "*'bank_level'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rsl_pack_wr.v" -match "*'single_level'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rsl_pack_wr.v" -match "*'wsingle_s_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rsl_pack_wr.v" -match "*'order_s_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rsl_pack_wr.v" -match "*'proxy_bank_level'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rsl_pack_wr.v" -match "*'proxy_burst_level'*"

// The activity counter select is checked against the region count before the upper bits are dropped.
lint_off -rule UNUSEDSIGNAL -file "*rtl/rsl_pwr.v" -match "*'count_sel'*"
