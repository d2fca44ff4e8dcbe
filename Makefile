# Rossland-VENC build

SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c
.DEFAULT_GOAL := help

BUILD ?= build
export TMPDIR := /tmp

# Parallel work scales with the core count. CI_NPROC stands in for nproc, for
# example to time a smaller machine. With JOBS empty, every Verilator build
# compiles its C++ under the job server of a make started with -j.
NPROC := $(or $(CI_NPROC),$(shell nproc))
JOBS ?=

# C++ optimization of the Verilator builds. The unit testbenches take minutes of
# CPU to compile and seconds to run, so they are compiled without optimization.
# The top-level testbench sets its own level.
SIM_OPT ?= -O0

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

# Testbench build and run options shared by every fragment. Every test build carries line,
# branch and cover-point coverage, and every run names its own data file with coverage_file.
# Code that runs once at start (Verilator's slow files) is compiled without optimization,
# because the coverage tables make one of its functions take gcc over 20 minutes at -O1.
COVERAGE_FLAGS ?= --coverage-line --coverage-user
SIM_FLAGS = --binary --timing --assert $(if $(JOBS),-j $(JOBS)) --x-initial unique \
	--x-assign unique -Wno-fatal -Wno-lint -Wno-style $(INCLUDES) $(LINT_WAIVERS) $(COVERAGE_FLAGS) \
	-MAKEFLAGS "OPT_FAST=$(SIM_OPT) OPT_SLOW=-O0 OPT_GLOBAL=$(SIM_OPT)"
SIM_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+1
coverage_file = +verilator+coverage+file+$(1)

# Shipped builds of the top level
LINT_BUILDS := default slice1 slice2 slice4 counters4 axi128 narrow
PARAMS_default :=
PARAMS_slice1 := MAX_SLICE_MB=1
PARAMS_slice2 := MAX_SLICE_MB=2
PARAMS_slice4 := MAX_SLICE_MB=4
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

.PHONY: help ci lint lint-lists lint-lib lint-format elab test synth clean \
	$(addprefix lint-,$(LINT_BUILDS))

help:
	@echo "make -j\$$(nproc) ci   every check that CI runs"
	@echo "make lint     Verilator -Wall and slang on every shipped build, Verible format of rtl/"
	@echo "make elab     Yosys elaboration checks (latches, loops, drivers)"
	@echo "make test     every unit and top-level test"
	@echo "make formal   SymbiYosys proofs under formal/"
	@echo "make mutants  deliberate faults from dv/mutants/mutants.csv against their tests"
	@echo "make coverage line, branch and cover-point coverage of the last make test"
	@echo "make synth    ASAP7 synthesis and slow-corner timing of the default build (not in CI)"
	@echo "make netlist-test   reset and top-level tests of the synthesized netlist (not in CI)"
	@echo "make synth-unit UNIT=name   ASAP7 synthesis and timing of one unit (not in CI)"
	@echo "make region-flops   flops per clock region, written to dv/tb/region_flops.txt"
	@echo "make pnr      ASAP7 layout of every block, with power from simulation (not in CI)"

# Continuous integration. The proofs run first and alone, because each has a wall-clock
# limit. Lint, elaboration, tests and mutants then share one job server, and coverage
# merges what the tests left. Every step runs even when an earlier one fails.

CI_TARGETS := test mutants lint elab

ci:
	@status=0; \
	echo "ci: formal"; $(MAKE) --no-print-directory formal || status=1; \
	echo "ci: $(CI_TARGETS)"; $(MAKE) --no-print-directory -k $(CI_TARGETS) || status=1; \
	echo "ci: coverage"; $(MAKE) --no-print-directory coverage || status=1; \
	if [ $$status -ne 0 ]; then echo "ci: FAIL"; exit 1; fi; \
	echo "ci: formal $(CI_TARGETS) coverage passed"

# Lint

lint: lint-lists lint-format lint-lib $(addprefix lint-,$(LINT_BUILDS))
	@echo "lint: every build clean"

lint-format:
	@echo "lint Verible format of rtl/*.v"
	@command -v verible-verilog-format >/dev/null || { echo "lint: verible-verilog-format is not on PATH"; exit 1; }
	@status=0; \
	for file in rtl/*.v; do \
	  verible-verilog-format --verify "$$file" >/dev/null 2>&1 || { echo "lint: $$file is not Verible-formatted"; status=1; }; \
	done; \
	exit $$status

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

TEST_FRAGMENTS := $(sort $(filter-out dv/coverage/%,$(wildcard dv/*/*.mk)))
TEST_TARGETS := $(foreach fragment,$(TEST_FRAGMENTS),test-$(basename $(notdir $(fragment))))

include $(TEST_FRAGMENTS)
include dv/coverage/coverage.mk

# Run every test target in one make, so shared prerequisites are built once. Under a
# make started with -j the targets share its job server; TEST_JOBS sets a count of
# its own. Each target's output is printed whole when it ends.
TEST_JOBS ?=
TEST_SYNC := $(if $(filter 1,$(TEST_JOBS)),none,target)

test: $(MODEL_LIB)
	@mkdir -p $(BUILD)/logs
	@echo "test: $(words $(TEST_TARGETS)) targets"
	@set +e; $(MAKE) --no-print-directory -k $(if $(TEST_JOBS),-j $(TEST_JOBS)) \
		--output-sync=$(TEST_SYNC) $(TEST_TARGETS) 2>&1 | tee $(BUILD)/logs/test.log; \
		echo $${PIPESTATUS[0]} > $(BUILD)/logs/test.rc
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

# Synthesis of the whole design and timing at the slow corner (not in CI)
# Example: make synth SYNTH_PARAMS="NUM_COUNTERS=4"

SYNTH_PARAMS ?=

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	SYNTH_WORK=$(CURDIR)/$(BUILD)/syn syn/synth/run.sh $(SYNTH_PARAMS)

# Netlist tests of the synthesized default build (not in CI, after make synth)
#
# netlist-reset starts the netlist from unknown state in Icarus and checks that every
# VALID, READY and interrupt output is known after reset. netlist-top runs one short
# bit-exact top-level test on the netlist in Verilator, with only the AXI checkers,
# because the other checkers bind into RTL modules that the netlist no longer has.
# netlist-rcount and netlist-code run the counter bank's and the code length function's
# own testbenches on their netlists. The whole netlist fits in neither simulator here,
# so netlist-reset and netlist-top run the top level with its sixteen counters in RTL,
# renamed so that they do not meet the netlist modules of the same name, and the
# counter netlist is tested on its own.

NETLIST_DIR := $(BUILD)/netlist
SYNTH_WORK := $(BUILD)/syn
CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
CELL_MODELS = $(sort $(wildcard $(CELL_DIR)/*_RVT_*.v)) $(CELL_DIR)/empty.v
NETLIST_CHECKERS := dv/checkers/rsl_axi_rd_chk.sv dv/checkers/rsl_axi_wr_chk.sv \
	dv/checkers/rsl_axil_chk.sv
NETLIST_TB_TEST ?= +test=clip +clip=testsrc2 +w=128 +h=64 +fmt=422 +rate=middle +sw=8 +seed=60
NETLIST_SIM_FLAGS := $(filter-out -j $(JOBS),$(SIM_FLAGS)) -j 3 --hierarchical dv/netlist/netlist.vlt

.PHONY: netlist-test netlist-reset netlist-reset-top netlist-reset-counter netlist-top \
	netlist-rcount netlist-code netlist-files

netlist-test:
	@status=0; \
	$(MAKE) --no-print-directory netlist-reset || status=1; \
	$(MAKE) --no-print-directory netlist-top || status=1; \
	$(MAKE) --no-print-directory netlist-rcount || status=1; \
	$(MAKE) --no-print-directory netlist-code || status=1; \
	if [ $$status -eq 0 ]; then echo "netlist-test: PASS"; else echo "netlist-test: FAIL"; fi; \
	exit $$status

NETLIST_COUNTER_RTL := rsl_rcount_counter rsl_tokenize rsl_chain rsl_code rsl_qmul
NETLIST_COUNTER_FILES := $(foreach part,$(NETLIST_COUNTER_RTL),$(SYNTH_WORK)/$(part)/netlist_linked.v)
NETLIST_TOP_FILES := $(foreach part,rsl_venc rsl_chain rsl_qpre rsl_ent rsl_dct_lane rsl_tokenize \
	rsl_qmul rsl_code,$(SYNTH_WORK)/$(part)/netlist_linked.v)
ICARUS_FLAGS := -g2005 -Irtl

# Copy the counter RTL with its modules renamed, and point the top-level netlist at it
netlist-files:
	@test -n "$(FLOW_HOME)" || { echo "netlist: FAIL, FLOW_HOME is not set"; exit 1; }
	@for file in $(NETLIST_TOP_FILES) $(NETLIST_COUNTER_FILES) $(CELL_MODELS); do \
	  test -f $$file || { echo "netlist: FAIL, $$file is missing (run make synth)"; exit 1; }; \
	done
	@mkdir -p $(NETLIST_DIR)/counter_rtl
	@for module in $(NETLIST_COUNTER_RTL); do \
	  sed -E 's/\<(rsl_(rcount_counter|tokenize|chain|code|qmul))\>/\1_rtl/g' rtl/$$module.v \
	    > $(NETLIST_DIR)/counter_rtl/$$module.v; \
	done
	sed 's/^  rsl_rcount_counter /  rsl_rcount_counter_rtl /' $(SYNTH_WORK)/rsl_venc/netlist_linked.v \
		> $(NETLIST_DIR)/top_counter_rtl.v
	sed 's/^module rsl_venc(/module rsl_venc_netlist(/' $(NETLIST_DIR)/top_counter_rtl.v \
		> $(NETLIST_DIR)/top_counter_rtl_renamed.v
	@grep -q '^module rsl_venc_netlist(' $(NETLIST_DIR)/top_counter_rtl_renamed.v || \
		{ echo "netlist: FAIL, no rsl_venc module in the netlist"; exit 1; }

netlist-reset:
	@status=0; \
	$(MAKE) --no-print-directory netlist-reset-top || status=1; \
	$(MAKE) --no-print-directory netlist-reset-counter || status=1; \
	exit $$status

netlist-reset-top: netlist-files
	@echo "netlist-reset-top: compiling the top-level netlist, counters in RTL, in Icarus"
	iverilog $(ICARUS_FLAGS) -o $(NETLIST_DIR)/reset.vvp -s tb_netlist_reset \
		dv/netlist/tb_netlist_reset.v $(NETLIST_DIR)/top_counter_rtl.v \
		$(filter-out $(SYNTH_WORK)/rsl_venc/%,$(NETLIST_TOP_FILES)) \
		$(addprefix $(NETLIST_DIR)/counter_rtl/,$(addsuffix .v,$(NETLIST_COUNTER_RTL))) \
		$(MACRO_FILES) $(CELL_MODELS) > $(NETLIST_DIR)/reset_build.log 2>&1 || \
		{ tail -n 20 $(NETLIST_DIR)/reset_build.log; exit 1; }
	@echo "netlist-reset-top: running"
	vvp -n $(NETLIST_DIR)/reset.vvp 2>&1 | tee $(NETLIST_DIR)/reset.log
	@grep -q '^PASS' $(NETLIST_DIR)/reset.log

netlist-reset-counter:
	@for file in $(NETLIST_COUNTER_FILES) $(CELL_MODELS); do \
	  test -f $$file || { echo "netlist: FAIL, $$file is missing (run make synth)"; exit 1; }; \
	done
	@mkdir -p $(NETLIST_DIR)
	@echo "netlist-reset-counter: compiling the counter netlist in Icarus"
	iverilog $(ICARUS_FLAGS) -o $(NETLIST_DIR)/counter_reset.vvp -s tb_counter_reset \
		dv/netlist/tb_counter_reset.v $(NETLIST_COUNTER_FILES) $(CELL_MODELS) \
		> $(NETLIST_DIR)/counter_reset_build.log 2>&1 || \
		{ tail -n 20 $(NETLIST_DIR)/counter_reset_build.log; exit 1; }
	@echo "netlist-reset-counter: running"
	vvp -n $(NETLIST_DIR)/counter_reset.vvp 2>&1 | tee $(NETLIST_DIR)/counter_reset.log
	@grep -q '^PASS' $(NETLIST_DIR)/counter_reset.log

netlist-top: netlist-files $(TB_DPI_OBJ) $(TB_MODEL_LIB) tb-clips
	@echo "netlist-top: building the top-level testbench on the netlist"
	$(VERILATOR) $(NETLIST_SIM_FLAGS) -Idv/tb --top-module tb_rsl_venc \
		dv/netlist/rsl_venc.sv $(NETLIST_DIR)/top_counter_rtl_renamed.v \
		$(filter-out $(SYNTH_WORK)/rsl_venc/%,$(NETLIST_TOP_FILES)) \
		$(addprefix $(NETLIST_DIR)/counter_rtl/,$(addsuffix .v,$(NETLIST_COUNTER_RTL))) \
		$(MACRO_FILES) $(CELL_MODELS) \
		$(NETLIST_CHECKERS) $(TB_SV) $(abspath $(TB_DPI_OBJ)) $(abspath $(TB_MODEL_LIB)) \
		-LDFLAGS -lm -Mdir $(NETLIST_DIR)/obj -o Vtb_rsl_venc > $(NETLIST_DIR)/top_build.log 2>&1 || \
		{ tail -n 40 $(NETLIST_DIR)/top_build.log; exit 1; }
	@echo "netlist-top: running $(NETLIST_TB_TEST)"
	$(NETLIST_DIR)/obj/Vtb_rsl_venc $(SIM_RUN_FLAGS) $(NETLIST_TB_TEST) +clipdir=$(TB_CLIPS) \
		2>&1 | tee $(NETLIST_DIR)/top.log
	@grep -q '^PASS' $(NETLIST_DIR)/top.log

# The counter bank's own testbench on the netlists of its counters and pre-scaler, with
# the bank's own logic in RTL
NETLIST_RCOUNT_PARTS := rsl_qpre rsl_rcount_counter rsl_chain rsl_tokenize rsl_qmul rsl_code
NETLIST_RCOUNT_FILES := $(foreach part,$(NETLIST_RCOUNT_PARTS),$(SYNTH_WORK)/$(part)/netlist_linked.v)

netlist-rcount: $(MODEL_LIB)
	@for file in $(NETLIST_RCOUNT_FILES) $(CELL_MODELS); do \
	  test -f $$file || { echo "netlist: FAIL, $$file is missing (run make synth)"; exit 1; }; \
	done
	@mkdir -p $(NETLIST_DIR)/rcount
	@echo "netlist-rcount: building tb_rsl_rcount on the counter netlists"
	$(VERILATOR) $(NETLIST_SIM_FLAGS) -Mdir $(NETLIST_DIR)/rcount --top-module tb_rsl_rcount \
		-GNUM_COUNTERS=8 $(RCOUNT_CFLAGS) rtl/rsl_fifo.v rtl/rsl_clkgate.v rtl/rsl_rs_rom.v \
		rtl/rsl_rcount.v $(NETLIST_RCOUNT_FILES) $(CELL_MODELS) dv/checkers/rsl_fifo_chk.sv \
		dv/checkers/rsl_rcount_chk.sv dv/rcount/tb_rsl_rcount.sv $(RCOUNT_C) $(abspath $(MODEL_LIB)) \
		> $(NETLIST_DIR)/rcount/build.log 2>&1 || { tail -n 40 $(NETLIST_DIR)/rcount/build.log; exit 1; }
	@echo "netlist-rcount: running"
	$(NETLIST_DIR)/rcount/Vtb_rsl_rcount $(SIM_RUN_FLAGS) 2>&1 | tee $(NETLIST_DIR)/rcount/run.log

# The code length function's own testbench on its netlist, the one part small enough to
# build quickly here
netlist-code: $(MODEL_LIB)
	@for file in $(SYNTH_WORK)/rsl_code/netlist_linked.v $(CELL_MODELS); do \
	  test -f $$file || { echo "netlist: FAIL, $$file is missing (run make synth)"; exit 1; }; \
	done
	@mkdir -p $(NETLIST_DIR)/code
	@echo "netlist-code: building tb_rsl_code on the rsl_code netlist"
	$(VERILATOR) $(SIM_FLAGS) -Wno-SPECIFYIGN -Mdir $(NETLIST_DIR)/code --top-module tb_rsl_code \
		$(RCOUNT_CFLAGS) $(SYNTH_WORK)/rsl_code/netlist_linked.v $(CELL_MODELS) \
		dv/rcount/tb_rsl_code.sv $(RCOUNT_C) $(abspath $(MODEL_LIB)) \
		> $(NETLIST_DIR)/code/build.log 2>&1 || { tail -n 40 $(NETLIST_DIR)/code/build.log; exit 1; }
	@echo "netlist-code: running"
	$(NETLIST_DIR)/code/Vtb_rsl_code $(SIM_RUN_FLAGS) 2>&1 | tee $(NETLIST_DIR)/code/run.log

# Flops per clock region of the default build, the weights of the clock-enable duty (not in CI)

.PHONY: region-flops

region-flops:
	python3 syn/region_flops.py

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
# One copy runs per CPU, each with a single build job.

MUTANT_TARGETS := test-common test-csr test-dct test-fetch test-sbuf test-rcount test-qsearch \
	test-ent test-pack test-top-short
MUTANT_PARALLEL ?= $(NPROC)
MUTANT_MODEL_FLAGS := -CFLAGS -I$(CURDIR)/dv/model
MUTANT_MAKE_ARGS := JOBS= SIM_OPT=-O0 OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 COVERAGE_FLAGS= \
	'ENT_CFLAGS=$(MUTANT_MODEL_FLAGS)' 'RCOUNT_CFLAGS=$(MUTANT_MODEL_FLAGS)' \
	'QSEARCH_CFLAGS=$(MUTANT_MODEL_FLAGS)'

.PHONY: mutants

mutants: $(MODEL_LIB)
	python3 tools/mutants.py run --parallel $(MUTANT_PARALLEL) --make-jobs 1 \
		--make-args "$(MUTANT_MAKE_ARGS)" --targets "$(MUTANT_TARGETS)"

# Formal proofs (SymbiYosys), one folder per proof under formal/, each task under a
# wall-clock limit, FORMAL_JOBS at a time
# Example: make formal FORMAL_PROOFS="fifo skid"

FORMAL_PROOFS ?=
FORMAL_TIMEOUT ?= 300
FORMAL_JOBS ?= $(NPROC)

.PHONY: formal

formal:
	FORMAL_TIMEOUT=$(FORMAL_TIMEOUT) FORMAL_JOBS=$(FORMAL_JOBS) formal/run.sh $(BUILD) $(FORMAL_PROOFS)

# Layout, unit by unit, with power from a traced top-level simulation (not in CI)
# Example: make pnr PNR_BLOCKS="rsl_csr rsl_pack"
# The include is optional because the mutant copies hold no syn/.

-include syn/pnr/pnr.mk
