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

# Builds under test, run in this order. A mutant row names the one build that its run needs.
RCOUNT_BUILDS ?= code qlane16 qlane24 token16 token24 bank8 bank4
rcount_tb = $(if $(filter code,$(1)),code,$(if $(filter qlane%,$(1)),qlane,$(if $(filter token%,$(1)),token,rcount)))
rcount_binary = $(RCOUNT_DIR)/$(1)/Vtb_rsl_$(call rcount_tb,$(1))

define rcount_run
$(call rcount_binary,$(1)) $(SIM_RUN_FLAGS) $(call coverage_file,$(RCOUNT_DIR)/$(1)/coverage.dat)

endef

test-rcount: $(foreach build,$(RCOUNT_BUILDS),$(call rcount_binary,$(build)))
	$(foreach build,$(RCOUNT_BUILDS),$(call rcount_run,$(build)))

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
