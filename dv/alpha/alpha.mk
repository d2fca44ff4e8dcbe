# Alpha coder tests

ALPHA_DIR := $(BUILD)/alpha
ALPHA_MODEL_LIB := $(MODEL_LIB)
ALPHA_LIB_RTL := rtl/rsl_fifo.v rtl/rsl_skid.v rtl/rsl_clkgate.v rtl/rsl_spram_tile.v rtl/rsl_spram.v
ALPHA_RTL ?= $(ALPHA_LIB_RTL) $(sort $(wildcard rtl/rsl_alpha*.v)) $(MACRO_FILES)
ALPHA_CHECKERS := dv/checkers/rsl_fifo_chk.sv dv/checkers/rsl_skid_chk.sv \
	$(sort $(wildcard dv/checkers/rsl_alpha*.sv))
ALPHA_TB := dv/alpha/tb_alpha_cover.sv dv/alpha/tb_rsl_alpha.sv
ALPHA_C ?= dv/alpha/tb_alpha.c
ALPHA_CFLAGS := -CFLAGS -I$(CURDIR)/dv/model

# Slice widths built by make test, widest first
ALPHA_MAX_MBS ?= 8 1 4 2

.PHONY: test-alpha

$(ALPHA_DIR)/max%/Vtb_rsl_alpha: $(ALPHA_RTL) rtl/rsl_defs.vh $(ALPHA_CHECKERS) $(ALPHA_TB) \
		$(ALPHA_C) $(ALPHA_MODEL_LIB)
	@echo "build tb_rsl_alpha with MAX_SLICE_MB=$*"
	@test -n "$(wildcard rtl/rsl_alpha.v)" || { echo "test-alpha: rtl/rsl_alpha.v missing"; exit 1; }
	@mkdir -p $(@D)
	$(VERILATOR) $(SIM_FLAGS) -Mdir $(@D) --top-module tb_rsl_alpha -GMAX_SLICE_MB=$* \
		$(ALPHA_CFLAGS) $(ALPHA_RTL) $(ALPHA_CHECKERS) $(ALPHA_TB) $(ALPHA_C) \
		$(ALPHA_MODEL_LIB) > $(@D)/build.log

test-alpha: $(foreach mbs,$(ALPHA_MAX_MBS),$(ALPHA_DIR)/max$(mbs)/Vtb_rsl_alpha)
	@status=0; \
	for mbs in $(ALPHA_MAX_MBS); do \
	  echo "test-alpha: MAX_SLICE_MB=$$mbs"; \
	  $(ALPHA_DIR)/max$$mbs/Vtb_rsl_alpha $(SIM_RUN_FLAGS) \
	    $(call coverage_file,$(ALPHA_DIR)/max$$mbs/coverage.dat) 2>&1 | \
	    tee $(ALPHA_DIR)/max$$mbs/run.log || status=1; \
	  grep -q "^PASS" $(ALPHA_DIR)/max$$mbs/run.log || status=1; \
	done; \
	exit $$status
