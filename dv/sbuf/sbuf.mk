# Slice buffer tests

SBUF_DIR := $(BUILD)/sbuf
SBUF_RTL := rtl/rsl_fifo.v rtl/rsl_spram_tile.v rtl/rsl_spram.v rtl/rsl_clkgate.v \
	rtl/rsl_scan_pos.v rtl/rsl_scan_raster.v rtl/rsl_scan_rot.v rtl/rsl_scan_odd_bank.v \
	rtl/rsl_scan_odd_row.v rtl/rsl_scan.v rtl/rsl_scan_word.v rtl/rsl_sbuf_wr.v rtl/rsl_sbuf_lane.v \
	rtl/rsl_sbuf_wr3.v rtl/rsl_sbuf_bank.v rtl/rsl_sbuf_bank3.v rtl/rsl_sbuf_ahead.v \
	rtl/rsl_sbuf_rd.v rtl/rsl_sbuf_rd3.v rtl/rsl_sbuf.v
SBUF_CHECKERS := dv/checkers/rsl_fifo_chk.sv dv/checkers/rsl_sbuf_chk.sv \
	dv/checkers/rsl_sbuf_wr_chk.sv dv/checkers/rsl_sbuf_wr3_chk.sv dv/checkers/rsl_sbuf_rd_chk.sv \
	dv/checkers/rsl_sbuf_rd3_chk.sv dv/checkers/rsl_sbuf_ahead_chk.sv
SBUF_TB := dv/sbuf/tb_rsl_sbuf.sv

# The testbench runs for seconds, so its C++ is built without optimization to halve the build.
SBUF_CFLAGS := -CFLAGS -O0

# Builds as name:MAX_SLICE_MB:NUM_COUNTERS:NUM_LANES, two lanes when the last field is left out
SBUF_BUILDS := default:8:8:2 counters4:8:4:2 slice1:1:8:2 slice2:2:4:2 slice4:4:8:2 \
	lanes3:8:8:3 lanes3_counters4:8:4:3 lanes3_slice2:2:4:3
SBUF_BINARIES := $(foreach build,$(SBUF_BUILDS),$(SBUF_DIR)/$(word 1,$(subst :, ,$(build)))/Vtb_rsl_sbuf)

.PHONY: test-sbuf test-sbuf-tables

define SBUF_BUILD_RULE
$(SBUF_DIR)/$(word 1,$(subst :, ,$(1)))/Vtb_rsl_sbuf: $(SBUF_RTL) rtl/rsl_defs.vh rtl/rsl_lanes.vh $(MACRO_FILES) \
		$(SBUF_CHECKERS) $(SBUF_TB)
	@echo "build tb_rsl_sbuf $(word 1,$(subst :, ,$(1)))"
	@mkdir -p $$(@D)
	$(VERILATOR) $(SIM_FLAGS) $(SBUF_CFLAGS) -Mdir $$(@D) --top-module tb_rsl_sbuf \
		-GMAX_SLICE_MB=$(word 2,$(subst :, ,$(1))) -GNUM_COUNTERS=$(word 3,$(subst :, ,$(1))) \
		-GNUM_LANES=$(or $(word 4,$(subst :, ,$(1))),2) \
		$(SBUF_RTL) $(MACRO_FILES) $(SBUF_CHECKERS) $(SBUF_TB) > $$(@D)/build.log
endef

$(foreach build,$(SBUF_BUILDS),$(eval $(call SBUF_BUILD_RULE,$(build))))

# Check the bank rotations over every group geometry of every build, and the RTL tables
# against their generator
test-sbuf-tables:
	@echo "check the scan tables and bank rotations"
	python3 tools/scan_rotation.py

test-sbuf: test-sbuf-tables $(SBUF_BINARIES)
	@passed=0; failed=0; \
	for binary in $(SBUF_BINARIES); do \
	  echo "run $$binary"; \
	  if $$binary $(SIM_RUN_FLAGS) $(call coverage_file,$$(dirname $$binary)/coverage.dat); then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; \
	echo "sbuf builds: $$passed passed, $$failed failed"; \
	test $$failed -eq 0

# Lint the three-lane slice buffers at every maximum slice width, because the three-lane top
# level is linted at 8 only
SBUF_LINT_SIZES := 1 2 4 8

.PHONY: lint-sbuf3
lint: lint-sbuf3

lint-sbuf3:
	@for size in $(SBUF_LINT_SIZES); do \
	  echo "lint rsl_sbuf NUM_LANES=3 MAX_SLICE_MB=$$size"; \
	  $(VERILATOR) --lint-only --quiet -Wall $(INCLUDES) $(LINT_WAIVERS) $(SBUF_RTL) $(MACRO_FILES) \
	    --top-module rsl_sbuf -GNUM_LANES=3 -GMAX_SLICE_MB=$$size || exit 1; \
	  $(SLANG) -q -Wextra -Werror $(INCLUDES) $(SBUF_RTL) $(MACRO_FILES) $(SBUF_CHECKERS) \
	    --top rsl_sbuf -G NUM_LANES=3 -G MAX_SLICE_MB=$$size || exit 1; \
	done
