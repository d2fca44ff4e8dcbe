# DCT unit test, on two lanes and on three

DCT_DIR := $(BUILD)/dct
DCT2_DIR := $(DCT_DIR)/lanes2
DCT3_DIR := $(DCT_DIR)/lanes3
DCT_RTL := rtl/rsl_dct.v rtl/rsl_dct_lane.v rtl/rsl_dct_row.v rtl/rsl_dct_col.v rtl/rsl_dct_feed.v \
	rtl/rsl_dct_luma.v rtl/rsl_fifo.v rtl/rsl_clkgate.v
DCT_HEADERS := rtl/rsl_defs.vh rtl/rsl_lanes.vh
DCT_CHECKERS := dv/checkers/rsl_dct_chk.sv dv/checkers/rsl_fifo_chk.sv
DCT_TB := dv/dct/tb_rsl_dct.sv
DCT_REF := dv/dct/rsl_fdct_ref.c dv/dct/rsl_fdct_ref.h
DCT_SCRIPT := dv/dct/dct_blocks.py

# The scripts need SciPy, which the Debian python3 has
DCT_PYTHON ?= $(firstword $(foreach python,python3 /usr/bin/python3,\
	$(if $(shell $(python) -c 'import scipy' 2>/dev/null && echo yes),$(python))))

.PHONY: test-dct

$(DCT_DIR)/blocks.hex: $(DCT_SCRIPT)
	@test -n "$(DCT_PYTHON)" || { echo "test-dct: no python3 with SciPy"; exit 1; }
	@mkdir -p $(DCT_DIR)
	$(DCT_PYTHON) $(DCT_SCRIPT) gen --out $@

# Build the testbench at one lane count: folder, NUM_LANES
define dct_build
$(1)/Vtb_rsl_dct: $(DCT_RTL) $(DCT_HEADERS) $(DCT_CHECKERS) $(DCT_TB) $(DCT_REF)
	@echo "build tb_rsl_dct, $(2) lanes"
	@mkdir -p $(1)
	$$(VERILATOR) $$(SIM_FLAGS) -Mdir $(1) --top-module tb_rsl_dct -GNUM_LANES=$(2) \
		-CFLAGS -I$$(CURDIR)/dv/dct $(DCT_RTL) $(DCT_CHECKERS) $(DCT_TB) \
		$$(CURDIR)/dv/dct/rsl_fdct_ref.c > $(1)/build.log
endef

$(eval $(call dct_build,$(DCT2_DIR),2))
$(eval $(call dct_build,$(DCT3_DIR),3))

# Builds under test. A mutant row names the one build that its run needs.
DCT_BUILDS ?= lanes2 lanes3
DCT_COVERAGE_lanes2 := coverage.dat
DCT_COVERAGE_lanes3 := coverage_lanes3.dat

define dct_run
@echo "test-dct: $(1)"
$(DCT_DIR)/$(1)/Vtb_rsl_dct $(SIM_RUN_FLAGS) $(call coverage_file,$(DCT_DIR)/$(DCT_COVERAGE_$(1))) \
	+blocks=$(DCT_DIR)/blocks.hex +coefs=$(DCT_DIR)/$(1)/coefs.txt
$(DCT_PYTHON) $(DCT_SCRIPT) score --blocks $(DCT_DIR)/blocks.hex --coefs $(DCT_DIR)/$(1)/coefs.txt

endef

test-dct: $(foreach build,$(DCT_BUILDS),$(DCT_DIR)/$(build)/Vtb_rsl_dct) $(DCT_DIR)/blocks.hex
	@test -n "$(DCT_PYTHON)" || { echo "test-dct: no python3 with SciPy"; exit 1; }
	$(foreach build,$(DCT_BUILDS),$(call dct_run,$(build)))

# Equivalence of the unit at default parameters with its RTL before the three-lane
# build, by eqy (not in CI, needs the git history)
DCT_EQUIV_DIR := $(DCT_DIR)/equiv
DCT_EQUIV_BASE := 1069bbd

.PHONY: equiv-dct

equiv-dct:
	@command -v eqy >/dev/null || { echo "equiv-dct: eqy is not on PATH"; exit 1; }
	@mkdir -p $(DCT_EQUIV_DIR)
	@echo "equiv-dct: rsl_dct against commit $(DCT_EQUIV_BASE)"
	git show $(DCT_EQUIV_BASE):rtl/rsl_dct.v > $(DCT_EQUIV_DIR)/rsl_dct_gold.v
	sed 's|@GOLD@|$(DCT_EQUIV_DIR)/rsl_dct_gold.v|' dv/dct/rsl_dct_equiv.eqy > $(DCT_EQUIV_DIR)/rsl_dct_equiv.eqy
	eqy -f -d $(DCT_EQUIV_DIR)/work -j $(or $(JOBS),2) $(DCT_EQUIV_DIR)/rsl_dct_equiv.eqy \
		> $(DCT_EQUIV_DIR)/eqy.log 2>&1 || { tail -20 $(DCT_EQUIV_DIR)/eqy.log; exit 1; }
	@grep -c "Proved equivalence of partition" $(DCT_EQUIV_DIR)/eqy.log | \
		xargs -I{} echo "equiv-dct: {} partitions proved equal"
	@grep -q "DONE (PASS" $(DCT_EQUIV_DIR)/eqy.log || { echo "equiv-dct: FAIL"; exit 1; }
	@echo "equiv-dct: PASS"
