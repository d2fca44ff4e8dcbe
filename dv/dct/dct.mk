# DCT unit test

DCT_DIR := $(BUILD)/dct
DCT_RTL := rtl/rsl_dct.v rtl/rsl_dct_lane.v rtl/rsl_dct_row.v rtl/rsl_dct_col.v rtl/rsl_fifo.v \
	rtl/rsl_clkgate.v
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

$(DCT_DIR)/Vtb_rsl_dct: $(DCT_RTL) $(DCT_CHECKERS) $(DCT_TB) $(DCT_REF)
	@echo "build tb_rsl_dct"
	@mkdir -p $(DCT_DIR)
	$(VERILATOR) $(SIM_FLAGS) -Mdir $(DCT_DIR) --top-module tb_rsl_dct \
		-CFLAGS -I$(CURDIR)/dv/dct $(DCT_RTL) $(DCT_CHECKERS) $(DCT_TB) \
		$(CURDIR)/dv/dct/rsl_fdct_ref.c > $(DCT_DIR)/build.log

test-dct: $(DCT_DIR)/Vtb_rsl_dct $(DCT_DIR)/blocks.hex
	@test -n "$(DCT_PYTHON)" || { echo "test-dct: no python3 with SciPy"; exit 1; }
	$(DCT_DIR)/Vtb_rsl_dct $(SIM_RUN_FLAGS) $(call coverage_file,$(DCT_DIR)/coverage.dat) +blocks=$(DCT_DIR)/blocks.hex +coefs=$(DCT_DIR)/coefs.txt
	$(DCT_PYTHON) $(DCT_SCRIPT) score --blocks $(DCT_DIR)/blocks.hex --coefs $(DCT_DIR)/coefs.txt
