# Rossland-VENC build

SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c
.DEFAULT_GOAL := help

BUILD ?= build
JOBS ?= 2
export TMPDIR := /tmp

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

RTL_LIST := rtl/rsl_venc.f
MACRO_LIST := rtl/macros.f
RTL_FILES := $(shell cat $(RTL_LIST))
MACRO_FILES := $(shell cat $(MACRO_LIST))
CHECKER_FILES := $(wildcard dv/checkers/*.sv)
LINT_WAIVERS := rtl/lint_waivers.vlt
INCLUDES := -Irtl

# Testbench build and run options shared by every fragment
SIM_FLAGS := --binary --timing --assert -j $(JOBS) --x-initial unique --x-assign unique \
	-Wno-fatal -Wno-lint -Wno-style $(INCLUDES) $(LINT_WAIVERS)
SIM_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+1

# Shipped builds of the top level
LINT_BUILDS := default slice1 counters4 axi128 narrow
PARAMS_default :=
PARAMS_slice1 := MAX_SLICE_MB=1
PARAMS_counters4 := NUM_COUNTERS=4
PARAMS_axi128 := AXI_DATA_W=128
PARAMS_narrow := MAX_WIDTH=512

# Shared blocks at shapes the top level may not reach
LIB_LINT_CASES := \
	rsl_fifo:WIDTH=8,DEPTH=2 rsl_fifo:WIDTH=33,DEPTH=5 rsl_fifo:WIDTH=256,DEPTH=64 \
	rsl_skid:WIDTH=1 rsl_skid:WIDTH=256 \
	rsl_spram:WIDTH=16,DEPTH=64 rsl_spram:WIDTH=256,DEPTH=256 rsl_spram:WIDTH=32,DEPTH=256 \
	rsl_spram:WIDTH=128,DEPTH=256 rsl_spram:WIDTH=64,DEPTH=256 rsl_spram:WIDTH=32,DEPTH=3072 \
	rsl_spram:WIDTH=40,DEPTH=600 rsl_clkgate:
LIB_FILES := rtl/rsl_fifo.v rtl/rsl_skid.v rtl/rsl_spram_tile.v rtl/rsl_spram.v rtl/rsl_clkgate.v

.PHONY: help lint lint-lists lint-lib elab test synth clean $(addprefix lint-,$(LINT_BUILDS))

help:
	@echo "make lint     Verilator -Wall and slang on every shipped build"
	@echo "make elab     Yosys elaboration checks (latches, loops, drivers)"
	@echo "make test     every unit and top-level test"
	@echo "make synth    ASAP7 synthesis of the default build (not in CI)"
	@echo "make synth-unit UNIT=name   ASAP7 synthesis and timing of one unit (not in CI)"
	@echo "make pnr      ASAP7 layout of every block, with power from simulation (not in CI)"

# Lint

lint: lint-lists lint-lib $(addprefix lint-,$(LINT_BUILDS))
	@echo "lint: every build clean"

# Check that the file lists name every RTL file once
lint-lists:
	@echo "lint file lists against rtl/"
	@diff <(ls rtl/*.v | sort) <(sort $(RTL_LIST)) || { echo "lint: $(RTL_LIST) out of step with rtl/"; exit 1; }
	@diff <(ls rtl/macros/*.v | sort) <(sort $(MACRO_LIST)) || { echo "lint: $(MACRO_LIST) out of step with rtl/macros/"; exit 1; }

$(addprefix lint-,$(LINT_BUILDS)): lint-%:
	@echo "lint $* ($(or $(PARAMS_$*),default parameters))"
	@test -f rtl/rsl_venc.v || { echo "lint: rtl/rsl_venc.v missing"; exit 1; }
	$(VERILATOR) --lint-only --quiet -Wall $(INCLUDES) $(LINT_WAIVERS) -f $(RTL_LIST) -f $(MACRO_LIST) \
		--top-module rsl_venc $(addprefix -G,$(PARAMS_$*))
	$(SLANG) -q -Wextra -Werror $(INCLUDES) -f $(RTL_LIST) -f $(MACRO_LIST) $(CHECKER_FILES) \
		--top rsl_venc $(addprefix -G ,$(PARAMS_$*))

lint-lib:
	@for item in $(LIB_LINT_CASES); do \
	  top=$${item%%:*}; params=$${item#*:}; \
	  echo "lint $$top $$params"; \
	  vparams=""; sparams=""; \
	  for p in $${params//,/ }; do vparams="$$vparams -G$$p"; sparams="$$sparams -G $$p"; done; \
	  $(VERILATOR) --lint-only --quiet -Wall $(LINT_WAIVERS) $(LIB_FILES) $(MACRO_FILES) --top-module $$top $$vparams; \
	  $(SLANG) -q -Wextra -Werror $(LIB_FILES) $(MACRO_FILES) --top $$top $$sparams; \
	done

# Elaboration checks

ELAB_LOG := $(BUILD)/elab

elab:
	@mkdir -p $(ELAB_LOG)
	@echo "elab: rsl_clkgate holds its one latch"
	$(YOSYS) -q -l $(ELAB_LOG)/clkgate.log -p "read_slang -U SYNTHESIS rtl/rsl_clkgate.v --top rsl_clkgate; \
		proc; select -assert-count 1 t:\$$dlatch; select -assert-none t:\$$adlatch t:\$$dlatchsr t:\$$sr"
	@echo "elab: rsl_venc has no latch, initial value, loop, undriven or multiply driven net"
	$(YOSYS) -q -l $(ELAB_LOG)/rsl_venc.log -p "read_slang -U SYNTHESIS $(INCLUDES) -f $(RTL_LIST) -f $(MACRO_LIST) \
		--top rsl_venc --blackboxed-module rsl_clkgate; hierarchy -check -top rsl_venc; proc; flatten; \
		select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; select -assert-none a:init; \
		check -assert"
	@echo "elab: clean"

# Tests

TEST_FRAGMENTS := $(sort $(wildcard dv/*/*.mk))
TEST_TARGETS := $(foreach fragment,$(TEST_FRAGMENTS),test-$(basename $(notdir $(fragment))))

include $(TEST_FRAGMENTS)

# Run every test target in one make, so shared prerequisites are built once. TEST_JOBS sets
# how many run at a time, and each target's output is printed whole when it ends.
TEST_JOBS ?= 1
TEST_SYNC := $(if $(filter 1,$(TEST_JOBS)),none,target)

test:
	@mkdir -p $(BUILD)/logs
	@echo "test: $(words $(TEST_TARGETS)) targets, $(TEST_JOBS) at a time"
	@set +e; $(MAKE) --no-print-directory -k -j $(TEST_JOBS) --output-sync=$(TEST_SYNC) \
		$(TEST_TARGETS) 2>&1 | tee $(BUILD)/logs/test.log; echo $${PIPESTATUS[0]} > $(BUILD)/logs/test.rc
	@passed=0; failed=0; failures=""; \
	for target in $(TEST_TARGETS); do \
	  if grep -q -e "\[[^]]*: $$target\] Error" -e "Target '$$target' not remade" \
	      -e "target '$$target'" $(BUILD)/logs/test.log; then \
	    failed=$$((failed + 1)); failures="$$failures $$target"; \
	  else \
	    passed=$$((passed + 1)); \
	  fi; \
	done; \
	if [ "$$(cat $(BUILD)/logs/test.rc)" != 0 ] && [ $$failed -eq 0 ]; then \
	  failed=1; failures=" make"; \
	fi; \
	if [ -n "$$failures" ]; then echo "failed:$$failures"; fi; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0 && test $$passed -gt 0

# Synthesis

SYNTH_DIR := $(BUILD)/syn

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
		WORK_HOME=$(CURDIR)/$(SYNTH_DIR) NUM_CORES=$$(nproc) synth

# Unit synthesis and timing, one unit at a time (not in CI)
# Example: make synth-unit UNIT=rsl_fifo UNIT_PARAMS="WIDTH=256 DEPTH=32"

.PHONY: synth-unit

synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: set UNIT, for example UNIT=rsl_dct"; exit 1; }
	syn/units/unit.sh $(UNIT) $(UNIT_PARAMS)

clean:
	rm -rf $(BUILD)

# Mutants
#
# Deliberate one-line faults from dv/mutants/mutants.csv, each planted in its own copy
# of rtl/ under build/mutants/ and run against its test. A test target joins the list
# below once its unit's tests pass, and rows of other targets are listed as waiting.
# Every test also runs on an unchanged copy and must pass there. Mutant builds compile
# their C++ without optimization because the builds take far longer than the runs.

MUTANT_TARGETS := test-common test-csr test-dct test-fetch test-sbuf test-rcount test-qsearch \
	test-ent test-pack
MUTANT_PARALLEL ?= 4
MUTANT_MODEL_FLAGS := -CFLAGS -I$(CURDIR)/dv/model
MUTANT_MAKE_ARGS := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 \
	'ENT_CFLAGS=$(MUTANT_MODEL_FLAGS)' 'RCOUNT_CFLAGS=$(MUTANT_MODEL_FLAGS)' \
	'QSEARCH_CFLAGS=$(MUTANT_MODEL_FLAGS)'

.PHONY: mutants

mutants:
	python3 tools/mutants.py run --parallel $(MUTANT_PARALLEL) --make-jobs $(JOBS) \
		--make-args "$(MUTANT_MAKE_ARGS)" --targets "$(MUTANT_TARGETS)"

# Formal proofs (SymbiYosys), one folder per proof under formal/
# Example: make formal FORMAL_PROOFS="fifo skid"

FORMAL_PROOFS ?=
FORMAL_TIMEOUT ?= 600

.PHONY: formal

formal:
	FORMAL_TIMEOUT=$(FORMAL_TIMEOUT) formal/run.sh $(BUILD) $(FORMAL_PROOFS)

# Layout, unit by unit, with power from a traced top-level simulation (not in CI)
# Example: make pnr PNR_BLOCKS="rsl_csr rsl_pack"

include syn/pnr/pnr.mk
