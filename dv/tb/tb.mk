# Top-level testbench

BUILD ?= build
NPROC ?= $(shell nproc)
VERILATOR ?= verilator
RTL_LIST ?= rtl/rsl_venc.f
MACRO_LIST ?= rtl/macros.f
CHECKER_FILES ?= $(wildcard dv/checkers/*.sv)
SIM_OPT ?= -O1
TB_OPT ?= -O1
TB_VARIANT_OPT ?= -O1
SIM_FLAGS ?= --binary --timing --assert --x-initial unique --x-assign unique \
	-Wno-fatal -Wno-lint -Wno-style -Irtl \
	-MAKEFLAGS "OPT_FAST=$(SIM_OPT) OPT_SLOW=-O0 OPT_GLOBAL=$(SIM_OPT)"
SIM_RUN_FLAGS ?= +verilator+rand+reset+2 +verilator+seed+1

# Shipped builds, named as in lint. Each has its own binary under $(BUILD)/tb-NAME,
# and the default build's is under $(BUILD)/tb.
TB_BUILDS := default counters4 slice1 slice2 slice4 axi128 narrow
PARAMS_default ?=
PARAMS_counters4 ?= NUM_COUNTERS=4
PARAMS_slice1 ?= MAX_SLICE_MB=1
PARAMS_slice2 ?= MAX_SLICE_MB=2
PARAMS_slice4 ?= MAX_SLICE_MB=4
PARAMS_axi128 ?= AXI_DATA_W=128
PARAMS_narrow ?= MAX_WIDTH=512

# Builds whose short set runs in make test
TB_CI_BUILDS ?= $(TB_BUILDS)

# Three-lane build and the sets that make test runs on it. Leave TB_LANES_SETS empty to keep
# the build out of make test. Any set can still run by name, for example
# make test-top TB_VARIANT=lanes3 TB_SET=lanes_frames
TB_LANE_BUILDS := lanes3
PARAMS_lanes3 ?= NUM_LANES=3
# Leave the three-lane build out on one or two cores, because there its build and set (about
# 30 CPU-minutes) take the CI run past its time limit. Name the set to run it there.
TB_LANES_SETS ?= $(if $(filter 1 2,$(NPROC)),,lanes3)

# Top-level tests that fail for a reason listed in Known issues, as build:test. Such a test
# still runs and prints its result, its failure does not fail the target, and its pass does,
# so that the list is kept up to date. The scale tests fail because the two-pass search
# passes over a fitting scale below its bracket.
TB_SCALE_TESTS := scale_smallest scale_smallest_422 scale_smallest_sweep
TB_KNOWN_FAIL ?= $(foreach build,default lanes3,$(addprefix $(build):,$(TB_SCALE_TESTS)))

# make test-top runs one set of the test list on one build, for example
# make test-top TB_VARIANT=axi128 TB_SET=builds
TB_VARIANT ?= default
TB_SET ?= ci
TB_TEST_JOBS ?= $(NPROC)

tb_dir = $(BUILD)/tb$(if $(filter-out default,$(1)),-$(1))
tb_bin = $(call tb_dir,$(1))/obj/Vtb_rsl_venc

# Run one set on one build: build, set, log folder
tb_run = TB_BUILD=$(1) TB_KNOWN_FAIL="$(TB_KNOWN_FAIL)" TB_TEST_JOBS=$(TB_TEST_JOBS) \
	dv/tb/run_tests.sh $(call tb_bin,$(1)) $(2) $(3) $(SIM_RUN_FLAGS) +clipdir=$(TB_CLIPS)

TB_CLIPS := $(BUILD)/clips
TB_VROOT := $(shell $(VERILATOR) --getenv VERILATOR_ROOT)
TB_CFLAGS := -O2 -std=c99 -fPIC -Wall -Idv/model -Isw -I$(TB_VROOT)/include/vltstd
TB_MODEL_LIB = $(MODEL_LIB)
TB_DPI_OBJ := $(BUILD)/tb/tb_dpi.o
TB_SV := dv/tb/tb_power_mon.sv dv/tb/tb_ctl_if.sv dv/tb/tb_axil_if.sv dv/tb/tb_pkg.sv \
	dv/tb/tb_axi_rd_mem.sv dv/tb/tb_axi_wr_mem.sv dv/tb/tb_rsl_venc.sv
TB_SV += dv/tb/tb_alpha_cover.sv dv/tb/tb_alpha_long_cover.sv dv/tb/tb_interlaced_cover.sv \
	dv/tb/tb_proxy_cover.sv dv/tb/tb_lanes3_cover.sv
TB_DEPS := $(TB_SV) $(wildcard dv/tb/*.svh) $(CHECKER_FILES) $(RTL_LIST) $(MACRO_LIST) \
	$(shell cat $(RTL_LIST) $(MACRO_LIST) 2>/dev/null) rtl/rsl_defs.vh
# The reference model library comes from the model's own fragment
ifndef MODEL_LIB
include dv/model/model.mk
endif

TB_CI_CLIPS := 128x64 256x48 66x32 512x128:testsrc2:422p10,444p12
# Interlaced clips, each one frame woven from two source frames
TB_CI_CLIPS += 128x64:testsrc2,mandelbrot,noise:422p10,444p12:i
TB_CI_CLIPS += 256x48:testsrc2,mandelbrot,noise:422p10,444p12:i
TB_CI_CLIPS += 66x32:testsrc2,mandelbrot,noise:422p10,444p12:i
TB_LONG_CLIPS := 1920x1080:testsrc2,mandelbrot 8192x4320:testsrc2:422p10
# 8K 4:4:4 for the throughput tests with alpha, whose alpha is the clip's luma
TB_LONG_CLIPS += 8192x4320:testsrc2:444p12
# 8K interlaced for the throughput tests of interlaced frames
TB_LONG_CLIPS += 8192x4320:testsrc2:422p10:i
# 4K for the duty test with the proxy
TB_LONG_CLIPS += 3840x2160:testsrc2:422p10
# Set of the test list that test-top-long runs (alpha_long holds the throughput tests with alpha)
TB_LONG_SET ?= long
# Wall-clock limit of each long test in seconds. An 8K frame with alpha takes about 4,300
# CPU-seconds, so raise the limit on a loaded machine.
TB_LONG_TIME_LIMIT ?= 5400

TB_CI_SETS := $(foreach build,$(filter-out default,$(TB_CI_BUILDS)),test-top-$(build))
TB_VARIANT_SETS := $(foreach build,$(filter-out default,$(TB_BUILDS)),test-top-$(build))
TB_LANES_TARGETS := $(if $(TB_LANES_SETS),test-top-lanes3)

.PHONY: test-top test-top-long test-top-builds test-top-lanes3 test-tb tb-build tb-clips tb-clips-long \
	$(foreach build,$(filter-out default,$(TB_BUILDS)),test-top-$(build))

test-tb: test-top $(TB_CI_SETS) $(TB_LANES_TARGETS)

test-top: $(call tb_bin,$(TB_VARIANT)) tb-clips
	@echo "test-top: set $(TB_SET) on the $(TB_VARIANT) build"
	$(call tb_run,$(TB_VARIANT),$(TB_SET),$(call tb_dir,$(TB_VARIANT))/logs-$(TB_SET))

test-top-long: $(call tb_bin,$(TB_VARIANT)) tb-clips tb-clips-long
	@echo "test-top-long: top-level tests with large frames, set $(TB_LONG_SET) on the $(TB_VARIANT) build"
	TB_TIME_LIMIT=$(TB_LONG_TIME_LIMIT) $(call tb_run,$(TB_VARIANT),$(TB_LONG_SET),$(call tb_dir,$(TB_VARIANT))/logs-$(TB_LONG_SET))

# Sets of the three-lane build in make test. Every set runs even when one before it fails.
test-top-lanes3: $(call tb_bin,lanes3) tb-clips
	@status=0; \
	for set in $(TB_LANES_SETS); do \
	  echo "test-top-lanes3: set $$set on the lanes3 build ($(PARAMS_lanes3))"; \
	  $(call tb_run,lanes3,$$set,$(call tb_dir,lanes3)/logs-$$set) || status=1; \
	done; \
	exit $$status

# Short sets of every build other than the default
test-top-builds: $(TB_VARIANT_SETS)
	@echo "test-top-builds: short sets of $(words $(TB_VARIANT_SETS)) builds"

$(foreach build,$(filter-out default,$(TB_BUILDS)),test-top-$(build)): test-top-%: \
		$(BUILD)/tb-%/obj/Vtb_rsl_venc tb-clips
	@echo "test-top-$*: short set on the $* build ($(PARAMS_$*))"
	$(call tb_run,$*,builds,$(BUILD)/tb-$*/logs-builds)

tb-build: $(call tb_bin,$(TB_VARIANT))

# Clips are made once by one make, because several test sets share them
tb-clips: $(TB_CLIPS)/.ci-clips

$(TB_CLIPS)/.ci-clips: tests/clips.sh dv/tb/tb.mk $(wildcard tests/cases/*)
	tests/clips.sh $(TB_CLIPS) $(TB_CI_CLIPS)
	python3 tests/cases/pictures.py $(TB_CLIPS)
	python3 tests/cases/scale_cases.py $(TB_CLIPS)
	@touch $@

tb-clips-long: tb-clips
	tests/clips.sh $(TB_CLIPS) $(TB_LONG_CLIPS)

$(TB_DPI_OBJ): dv/tb/tb_dpi.c dv/model/rsl_model.h sw/rsl_venc_regs.h
	@mkdir -p $(dir $@)
	$(CC) $(TB_CFLAGS) -c $< -o $@

# One Verilator build per shipped build. SIM_FLAGS make every warning non-fatal, so an
# elaboration $error of the RTL (USERERROR) is made fatal again here, or a build of
# parameters that the RTL rejects would still compile. The default build runs the whole
# set, so its C++ is optimized (TB_OPT). The other builds run the short set, whose frames
# ran four times slower without optimization (build_frames, 204 s against 50 s in one CI
# run), more than the optimization costs, so they are optimized too (TB_VARIANT_OPT).
# make coverage merges the runs of the default build and of the three-lane sets, so the
# other builds leave out the coverage instrumentation (TB_VARIANT_COVERAGE).
TB_VARIANT_COVERAGE ?=
TB_COVERAGE_BUILDS := default $(if $(TB_LANES_SETS),$(TB_LANE_BUILDS))

define TB_BUILD_RULE
$(call tb_bin,$(1)): SIM_OPT = $(if $(filter default,$(1)),$(TB_OPT),$(TB_VARIANT_OPT))
$(call tb_bin,$(1)): COVERAGE_FLAGS := $(if $(filter $(TB_COVERAGE_BUILDS),$(1)),$(COVERAGE_FLAGS),$(TB_VARIANT_COVERAGE))
$(call tb_bin,$(1)): $(TB_DEPS) $(TB_DPI_OBJ) $(TB_MODEL_LIB)
	@echo "build tb_rsl_venc $(1) ($(or $(PARAMS_$(1)),default parameters))"
	@mkdir -p $(call tb_dir,$(1))
	@rm -f $$@
	$(VERILATOR) $$(SIM_FLAGS) -Werror-USERERROR -Idv/tb --top-module tb_rsl_venc $(addprefix -G,$(PARAMS_$(1))) \
		-f $(RTL_LIST) -f $(MACRO_LIST) $(CHECKER_FILES) $(TB_SV) \
		$(abspath $(TB_DPI_OBJ)) $(abspath $(TB_MODEL_LIB)) -LDFLAGS -lm \
		-Mdir $(call tb_dir,$(1))/obj -o Vtb_rsl_venc > $(call tb_dir,$(1))/build.log 2>&1 || \
		{ tail -n 40 $(call tb_dir,$(1))/build.log; exit 1; }
	@echo "tb $(1): $$$$(grep -c '%Warning' $(call tb_dir,$(1))/build.log || true) build warnings, see $(call tb_dir,$(1))/build.log"
endef

$(foreach build,$(TB_BUILDS) $(TB_LANE_BUILDS),$(eval $(call TB_BUILD_RULE,$(build))))

# Small frames of generated pictures, short enough for the mutant run of rsl_pwr
.PHONY: test-top-short test-duty-4k

test-top-short: $(call tb_bin,default)
	@echo "test-top-short: small top-level frames"
	TB_BUILD=default TB_KNOWN_FAIL="$(TB_KNOWN_FAIL)" dv/tb/run_tests.sh $(call tb_bin,default) short \
		$(call tb_dir,default)/logs-short $(SIM_RUN_FLAGS)

# Clock-enable duty of 3840 x 2160 4:2:2 frames at 60 frames per second (not in CI)
# and on the three-lane build in 4:4:4 too (make test-duty-4k TB_VARIANT=lanes3 TB_DUTY_SET=lanes3_duty)
TB_DUTY_CLIPS := 3840x2160:testsrc2:422p10,444p12
TB_DUTY_SET ?= duty4k

test-duty-4k: $(call tb_bin,$(TB_VARIANT)) tb-clips
	tests/clips.sh $(TB_CLIPS) $(TB_DUTY_CLIPS)
	@echo "test-duty-4k: clock-enable duty at a quarter of capacity, set $(TB_DUTY_SET) on the $(TB_VARIANT) build"
	TB_TIME_LIMIT=14400 TB_BUILD=$(TB_VARIANT) TB_KNOWN_FAIL="$(TB_KNOWN_FAIL)" dv/tb/run_tests.sh \
		$(call tb_bin,$(TB_VARIANT)) $(TB_DUTY_SET) $(call tb_dir,$(TB_VARIANT))/logs-$(TB_DUTY_SET) $(SIM_RUN_FLAGS) +clipdir=$(TB_CLIPS)
