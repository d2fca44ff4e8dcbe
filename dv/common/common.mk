# Shared block tests

COMMON_DIR := $(BUILD)/common
COMMON_TB := dv/common/tb_stream_case.sv dv/common/tb_spram_case.sv dv/common/tb_clkgate_case.sv \
	dv/common/tb_rsl_common.sv
COMMON_CHECKERS := dv/checkers/rsl_fifo_chk.sv dv/checkers/rsl_skid_chk.sv dv/checkers/rsl_stream_chk.sv

.PHONY: test-common

$(COMMON_DIR)/Vtb_rsl_common: $(LIB_FILES) $(MACRO_FILES) $(COMMON_CHECKERS) $(COMMON_TB)
	@echo "build tb_rsl_common"
	@mkdir -p $(COMMON_DIR)
	$(VERILATOR) $(SIM_FLAGS) -Mdir $(COMMON_DIR) --top-module tb_rsl_common \
		$(LIB_FILES) $(MACRO_FILES) $(COMMON_CHECKERS) $(COMMON_TB) > $(COMMON_DIR)/build.log

test-common: $(COMMON_DIR)/Vtb_rsl_common
	$(COMMON_DIR)/Vtb_rsl_common $(SIM_RUN_FLAGS) $(call coverage_file,$(COMMON_DIR)/coverage.dat)
