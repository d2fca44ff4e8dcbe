# Top-level testbench

BUILD ?= build
JOBS ?= 2
VERILATOR ?= verilator
RTL_LIST ?= rtl/rsl_venc.f
MACRO_LIST ?= rtl/macros.f
CHECKER_FILES ?= $(wildcard dv/checkers/*.sv)
SIM_FLAGS ?= --binary --timing --assert -j $(JOBS) --x-initial unique --x-assign unique \
	-Wno-fatal -Wno-lint -Wno-style -Irtl
SIM_RUN_FLAGS ?= +verilator+rand+reset+2 +verilator+seed+1

# A build variant takes top-level parameters, for example
# make test-top TB_VARIANT=axi128 TB_PARAMS="AXI_DATA_W=128"
TB_VARIANT ?=
TB_PARAMS ?=
TB_DIR := $(BUILD)/tb$(if $(TB_VARIANT),-$(TB_VARIANT))
TB_BIN := $(TB_DIR)/obj/Vtb_rsl_venc
TB_CLIPS := $(BUILD)/clips
TB_VROOT := $(shell $(VERILATOR) --getenv VERILATOR_ROOT)
TB_CFLAGS := -O2 -std=c99 -fPIC -Wall -Idv/model -I$(TB_VROOT)/include/vltstd
TB_MODEL_LIB = $(MODEL_LIB)
TB_DPI_OBJ := $(TB_DIR)/tb_dpi.o
TB_SV := dv/tb/tb_ctl_if.sv dv/tb/tb_axil_if.sv dv/tb/tb_pkg.sv dv/tb/tb_axi_rd_mem.sv \
	dv/tb/tb_axi_wr_mem.sv dv/tb/tb_rsl_venc.sv
TB_DEPS := $(TB_SV) $(wildcard dv/tb/*.svh) $(CHECKER_FILES) $(RTL_LIST) $(MACRO_LIST) \
	$(shell cat $(RTL_LIST) $(MACRO_LIST) 2>/dev/null) rtl/rsl_defs.vh
# The reference model library comes from the model's own fragment
ifndef MODEL_LIB
include dv/model/model.mk
endif

TB_CI_CLIPS := 128x64 256x48 66x32
TB_LONG_CLIPS := 1920x1080:testsrc2,mandelbrot 8192x4320:testsrc2:422p10

.PHONY: test-top test-top-long test-tb tb-build tb-clips tb-clips-long

test-tb: test-top

test-top: tb-build tb-clips
	@echo "test-top: top-level tests"
	dv/tb/run_tests.sh $(TB_BIN) ci $(TB_DIR)/logs $(SIM_RUN_FLAGS) +clipdir=$(TB_CLIPS)

test-top-long: tb-build tb-clips tb-clips-long
	@echo "test-top-long: top-level tests with large frames"
	TB_TIME_LIMIT=5400 dv/tb/run_tests.sh $(TB_BIN) long $(TB_DIR)/logs-long $(SIM_RUN_FLAGS) +clipdir=$(TB_CLIPS)

tb-build: $(TB_BIN)

tb-clips:
	tests/clips.sh $(TB_CLIPS) $(TB_CI_CLIPS)

tb-clips-long:
	tests/clips.sh $(TB_CLIPS) $(TB_LONG_CLIPS)

$(TB_DPI_OBJ): dv/tb/tb_dpi.c dv/model/rsl_model.h
	@mkdir -p $(dir $@)
	$(CC) $(TB_CFLAGS) -c $< -o $@

$(TB_BIN): $(TB_DEPS) $(TB_DPI_OBJ) $(TB_MODEL_LIB)
	@mkdir -p $(TB_DIR)
	@rm -f $@
	$(VERILATOR) $(SIM_FLAGS) -Idv/tb --top-module tb_rsl_venc $(addprefix -G,$(TB_PARAMS)) \
		-f $(RTL_LIST) -f $(MACRO_LIST) $(CHECKER_FILES) $(TB_SV) \
		$(abspath $(TB_DPI_OBJ)) $(abspath $(TB_MODEL_LIB)) -LDFLAGS -lm \
		-Mdir $(TB_DIR)/obj -o Vtb_rsl_venc > $(TB_DIR)/build.log 2>&1 || \
		{ tail -n 40 $(TB_DIR)/build.log; exit 1; }
	@echo "tb: $$(grep -c '%Warning' $(TB_DIR)/build.log || true) build warnings, see $(TB_DIR)/build.log"

# Small frames of generated pictures, short enough for the mutant run of rsl_pwr
.PHONY: test-top-short test-duty-4k

test-top-short: tb-build
	@echo "test-top-short: small top-level frames"
	dv/tb/run_tests.sh $(TB_BIN) short $(TB_DIR)/logs-short $(SIM_RUN_FLAGS)

# Clock-enable duty of 3840 x 2160 4:2:2 frames at 60 frames per second (not in CI)
TB_DUTY_CLIPS := 3840x2160:testsrc2:422p10

test-duty-4k: tb-build
	tests/clips.sh $(TB_CLIPS) $(TB_DUTY_CLIPS)
	@echo "test-duty-4k: clock-enable duty at a quarter of capacity"
	TB_TIME_LIMIT=14400 dv/tb/run_tests.sh $(TB_BIN) duty4k $(TB_DIR)/logs-duty $(SIM_RUN_FLAGS) \
		+clipdir=$(TB_CLIPS)
