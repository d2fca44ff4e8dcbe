# Scale search and rate control test

QSEARCH_DIR := $(BUILD)/qsearch
QSEARCH_MODEL_LIB := $(MODEL_LIB)
QSEARCH_RTL := rtl/rsl_fifo.v rtl/rsl_qsearch.v
QSEARCH_CHECKERS := dv/checkers/rsl_fifo_chk.sv dv/checkers/rsl_qsearch_chk.sv
QSEARCH_C := dv/qsearch/tb_qsearch.c
QSEARCH_CFLAGS := -CFLAGS -I$(CURDIR)/dv/model

.PHONY: test-qsearch

$(QSEARCH_DIR)/search%/Vtb_rsl_qsearch: $(QSEARCH_RTL) rtl/rsl_defs.vh $(QSEARCH_CHECKERS) \
		dv/qsearch/tb_rsl_qsearch.sv $(QSEARCH_C) $(QSEARCH_MODEL_LIB)
	@echo "build tb_rsl_qsearch with $* counters"
	@mkdir -p $(@D)
	$(VERILATOR) $(SIM_FLAGS) -Mdir $(@D) --top-module tb_rsl_qsearch -GNUM_COUNTERS=$* \
		$(QSEARCH_CFLAGS) $(QSEARCH_RTL) $(QSEARCH_CHECKERS) dv/qsearch/tb_rsl_qsearch.sv \
		$(QSEARCH_C) $(QSEARCH_MODEL_LIB) > $(@D)/build.log

# Builds under test. A mutant row names the one build that its run needs.
QSEARCH_BUILDS ?= search8 search4

define qsearch_run
$(QSEARCH_DIR)/$(1)/Vtb_rsl_qsearch $(SIM_RUN_FLAGS) $(call coverage_file,$(QSEARCH_DIR)/$(1)/coverage.dat)

endef

test-qsearch: $(foreach build,$(QSEARCH_BUILDS),$(QSEARCH_DIR)/$(build)/Vtb_rsl_qsearch)
	$(foreach build,$(QSEARCH_BUILDS),$(call qsearch_run,$(build)))
