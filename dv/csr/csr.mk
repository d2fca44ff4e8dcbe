# Register block tests

CSR_DIR := $(BUILD)/csr
CSR_RTL := rtl/rsl_fifo.v rtl/rsl_spram_tile.v rtl/rsl_spram.v rtl/rsl_csr_check.v rtl/rsl_csr_proxy.v \
	rtl/rsl_csr_regs.v rtl/rsl_csr_queue.v rtl/rsl_csr_frame.v rtl/rsl_csr_result.v rtl/rsl_csr.v rtl/rsl_pwr.v
CSR_CHECKERS := dv/checkers/rsl_fifo_chk.sv dv/checkers/rsl_csr_chk.sv dv/checkers/rsl_pwr_chk.sv
CSR_TB := dv/csr/tb_rsl_csr.sv

.PHONY: test-csr

$(CSR_DIR)/Vtb_rsl_csr: $(CSR_RTL) $(MACRO_FILES) $(CSR_CHECKERS) $(CSR_TB) rtl/rsl_defs.vh
	@echo "build tb_rsl_csr"
	@mkdir -p $(CSR_DIR)
	$(VERILATOR) $(SIM_FLAGS) -Mdir $(CSR_DIR) --top-module tb_rsl_csr \
		$(CSR_RTL) $(MACRO_FILES) $(CSR_CHECKERS) $(CSR_TB) > $(CSR_DIR)/build.log

test-csr: $(CSR_DIR)/Vtb_rsl_csr
	$(CSR_DIR)/Vtb_rsl_csr $(SIM_RUN_FLAGS) $(call coverage_file,$(CSR_DIR)/coverage.dat)
