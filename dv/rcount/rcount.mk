# Counter bank and code length tests

RCOUNT_DIR := $(BUILD)/rcount
RCOUNT_MODEL_LIB := $(MODEL_LIB)
RCOUNT_CORE_RTL := rtl/rsl_rw_rom.v rtl/rsl_rs_rom.v rtl/rsl_qpre.v rtl/rsl_qmul.v \
	rtl/rsl_tokenize.v rtl/rsl_chain.v rtl/rsl_code.v
RCOUNT_RTL := rtl/rsl_fifo.v rtl/rsl_clkgate.v $(RCOUNT_CORE_RTL) rtl/rsl_rcount_counter.v \
	rtl/rsl_rcount.v
RCOUNT_HEADERS := rtl/rsl_defs.vh rtl/rsl_lanes.vh rtl/rsl_token.vh
RCOUNT_CHECKERS := dv/checkers/rsl_fifo_chk.sv dv/checkers/rsl_tokenize_chk.sv \
	dv/checkers/rsl_chain_chk.sv dv/checkers/rsl_rcount_chk.sv
RCOUNT_C := dv/rcount/tb_rcount.c
RCOUNT_CFLAGS := -CFLAGS -I$(CURDIR)/dv/model

.PHONY: test-rcount

$(RCOUNT_DIR)/code/Vtb_rsl_code: rtl/rsl_code.v $(RCOUNT_HEADERS) dv/rcount/tb_rsl_code.sv \
		$(RCOUNT_C) $(RCOUNT_MODEL_LIB)
	@echo "build tb_rsl_code"
	@mkdir -p $(@D)
	$(VERILATOR) $(SIM_FLAGS) -Mdir $(@D) --top-module tb_rsl_code $(RCOUNT_CFLAGS) \
		rtl/rsl_code.v dv/rcount/tb_rsl_code.sv $(RCOUNT_C) $(RCOUNT_MODEL_LIB) > $(@D)/build.log

$(RCOUNT_DIR)/bank%/Vtb_rsl_rcount: $(RCOUNT_RTL) $(RCOUNT_HEADERS) $(RCOUNT_CHECKERS) \
		dv/rcount/tb_rsl_rcount.sv $(RCOUNT_C) $(RCOUNT_MODEL_LIB)
	@echo "build tb_rsl_rcount with $* counters"
	@mkdir -p $(@D)
	$(VERILATOR) $(SIM_FLAGS) -Mdir $(@D) --top-module tb_rsl_rcount -GNUM_COUNTERS=$* \
		$(RCOUNT_CFLAGS) $(RCOUNT_RTL) $(RCOUNT_CHECKERS) dv/rcount/tb_rsl_rcount.sv $(RCOUNT_C) \
		$(RCOUNT_MODEL_LIB) > $(@D)/build.log

test-rcount: $(RCOUNT_DIR)/code/Vtb_rsl_code $(RCOUNT_DIR)/bank8/Vtb_rsl_rcount \
		$(RCOUNT_DIR)/bank4/Vtb_rsl_rcount $(RCOUNT_DIR)/token16/Vtb_rsl_token \
		$(RCOUNT_DIR)/token24/Vtb_rsl_token $(RCOUNT_DIR)/qlane16/Vtb_rsl_qlane \
		$(RCOUNT_DIR)/qlane24/Vtb_rsl_qlane
	$(RCOUNT_DIR)/code/Vtb_rsl_code $(SIM_RUN_FLAGS) $(call coverage_file,$(RCOUNT_DIR)/code/coverage.dat)
	$(RCOUNT_DIR)/qlane16/Vtb_rsl_qlane $(SIM_RUN_FLAGS) \
		$(call coverage_file,$(RCOUNT_DIR)/qlane16/coverage.dat)
	$(RCOUNT_DIR)/qlane24/Vtb_rsl_qlane $(SIM_RUN_FLAGS) \
		$(call coverage_file,$(RCOUNT_DIR)/qlane24/coverage.dat)
	$(RCOUNT_DIR)/token16/Vtb_rsl_token $(SIM_RUN_FLAGS) \
		$(call coverage_file,$(RCOUNT_DIR)/token16/coverage.dat)
	$(RCOUNT_DIR)/token24/Vtb_rsl_token $(SIM_RUN_FLAGS) \
		$(call coverage_file,$(RCOUNT_DIR)/token24/coverage.dat)
	$(RCOUNT_DIR)/bank8/Vtb_rsl_rcount $(SIM_RUN_FLAGS) \
		$(call coverage_file,$(RCOUNT_DIR)/bank8/coverage.dat)
	$(RCOUNT_DIR)/bank4/Vtb_rsl_rcount $(SIM_RUN_FLAGS) \
		$(call coverage_file,$(RCOUNT_DIR)/bank4/coverage.dat)

# Token path and one counter at both lane counts
TOKEN_RTL := rtl/rsl_qmul.v rtl/rsl_tokenize.v rtl/rsl_chain.v rtl/rsl_code.v \
	rtl/rsl_rcount_counter.v
TOKEN_HEADERS := rtl/rsl_defs.vh rtl/rsl_lanes.vh rtl/rsl_token.vh
TOKEN_CHECKERS := dv/checkers/rsl_tokenize_chk.sv dv/checkers/rsl_chain_chk.sv
TOKEN_C := dv/rcount/tb_token.c

$(RCOUNT_DIR)/token%/Vtb_rsl_token: $(TOKEN_RTL) $(TOKEN_HEADERS) $(TOKEN_CHECKERS) \
		dv/rcount/tb_rsl_token.sv $(TOKEN_C) $(RCOUNT_MODEL_LIB)
	@echo "build tb_rsl_token at $* lanes"
	@mkdir -p $(@D)
	$(VERILATOR) $(SIM_FLAGS) -Mdir $(@D) --top-module tb_rsl_token -GNUM_LANES=$(if $(filter 24,$*),3,2) \
		$(RCOUNT_CFLAGS) $(TOKEN_RTL) $(TOKEN_CHECKERS) dv/rcount/tb_rsl_token.sv $(TOKEN_C) \
		$(RCOUNT_MODEL_LIB) > $(@D)/build.log

# Quantizer lanes at both lane counts
QLANE_RTL := rtl/rsl_rw_rom.v rtl/rsl_qpre.v rtl/rsl_qmul.v

$(RCOUNT_DIR)/qlane%/Vtb_rsl_qlane: $(QLANE_RTL) $(TOKEN_HEADERS) dv/rcount/tb_rsl_qlane.sv
	@echo "build tb_rsl_qlane at $* lanes"
	@mkdir -p $(@D)
	$(VERILATOR) $(SIM_FLAGS) -Mdir $(@D) --top-module tb_rsl_qlane -GNUM_LANES=$(if $(filter 24,$*),3,2) \
		$(QLANE_RTL) dv/rcount/tb_rsl_qlane.sv > $(@D)/build.log
