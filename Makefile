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

# Verilator compiles its C++ through ccache when it is installed. The cache sits in
# the build folder and the mutant copies share it, so a copy recompiles only the
# files that its fault changes, and the runtime library is compiled once per flag set.
CCACHE := $(shell command -v ccache 2>/dev/null)
export OBJCACHE := $(if $(CCACHE),ccache)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)

# Make variables of Verilator's C++ build, for example to leave out its precompiled header
SIM_MAKE_VARS ?=

RTL_LIST := rtl/rsl_venc.f
MACRO_LIST := rtl/macros.f
RTL_FILES := $(shell cat $(RTL_LIST))
MACRO_FILES := $(shell cat $(MACRO_LIST))
CHECKER_FILES := $(wildcard dv/checkers/*.sv)
LINT_WAIVERS := rtl/lint_waivers.vlt
INCLUDES := -Irtl

# Testbench build and run options shared by every fragment. Every unit test build and the
# default top-level build carry line, branch and cover-point coverage, and every run names
# its own data file with coverage_file.
# Code that runs once at start (Verilator's slow files) is compiled without optimization,
# because the coverage tables make one of its functions take gcc over 20 minutes at -O1.
COVERAGE_FLAGS ?= --coverage-line --coverage-user
SIM_FLAGS = --binary --timing --assert $(if $(JOBS),-j $(JOBS)) --x-initial unique \
	--x-assign unique -Wno-fatal -Wno-lint -Wno-style $(INCLUDES) $(LINT_WAIVERS) $(COVERAGE_FLAGS) \
	-MAKEFLAGS "OPT_FAST=$(SIM_OPT) OPT_SLOW=-O0 OPT_GLOBAL=$(SIM_OPT) $(SIM_MAKE_VARS)"
SIM_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+1
coverage_file = +verilator+coverage+file+$(1)

# Shipped builds of the top level
LINT_BUILDS := default slice1 slice2 slice4 counters4 axi128 narrow lanes3
PARAMS_default :=
PARAMS_slice1 := MAX_SLICE_MB=1
PARAMS_slice2 := MAX_SLICE_MB=2
PARAMS_slice4 := MAX_SLICE_MB=4
PARAMS_counters4 := NUM_COUNTERS=4
PARAMS_axi128 := AXI_DATA_W=128
PARAMS_narrow := MAX_WIDTH=512
PARAMS_lanes3 := NUM_LANES=3

# Shared blocks at shapes the top level may not reach
LIB_LINT_CASES := \
	rsl_fifo:WIDTH=8,DEPTH=2 rsl_fifo:WIDTH=33,DEPTH=5 rsl_fifo:WIDTH=256,DEPTH=64 \
	rsl_skid:WIDTH=1 rsl_skid:WIDTH=256 \
	rsl_spram:WIDTH=16,DEPTH=64 rsl_spram:WIDTH=256,DEPTH=256 rsl_spram:WIDTH=32,DEPTH=256 \
	rsl_spram:WIDTH=128,DEPTH=256 rsl_spram:WIDTH=64,DEPTH=256 rsl_spram:WIDTH=32,DEPTH=3072 \
	rsl_spram:WIDTH=40,DEPTH=600 rsl_spram:WIDTH=256,DEPTH=64 rsl_spram:WIDTH=256,DEPTH=32 \
	rsl_clkgate:
LIB_FILES := rtl/rsl_fifo.v rtl/rsl_skid.v rtl/rsl_spram_tile.v rtl/rsl_spram.v rtl/rsl_clkgate.v

# The alpha coder is also linted and elaborated on its own top, at every maximum slice width
ALPHA_SIZES := 1 2 4 8

.PHONY: help ci lint lint-lists lint-lib lint-alpha lint-format elab elab-lanes3 elab-alpha test synth clean \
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
	@echo "make region-flops   flops per clock region, written to dv/tb/region_flops*.txt"
	@echo "make pnr      ASAP7 layout of every block, with power from simulation (not in CI)"
	@echo "make pnr-lanes3   ASAP7 layout of the blocks that are new or wider on the three-lane build"
	@echo "make pnr-stage PNR_BLOCKS=...   timing and clock trees of a layout stopped before routing ended"

# Continuous integration. The proofs run first and alone, because each has a wall-clock
# limit. Lint, elaboration, tests and mutants then share one job server, and coverage
# merges what the tests left. Every step runs even when an earlier one fails.

CI_TARGETS := test mutants lint elab

ci:
	@status=0; \
	echo "ci: formal"; $(MAKE) --no-print-directory formal || status=1; \
	echo "ci: $(CI_TARGETS) ($$SECONDS s)"; \
	$(MAKE) --no-print-directory -k $(CI_TARGETS) MUTANT_LEAVE_OUT="$(MUTANT_THREE_LANE_ROWS)" || status=1; \
	echo "ci: coverage ($$SECONDS s)"; $(MAKE) --no-print-directory coverage || status=1; \
	if [ $$status -ne 0 ]; then echo "ci: FAIL ($$SECONDS s)"; exit 1; fi; \
	echo "ci: formal $(CI_TARGETS) coverage passed ($$SECONDS s)"

# Lint

lint: lint-lists lint-format lint-lib lint-alpha lint-reject $(addprefix lint-,$(LINT_BUILDS))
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

# Builds that must stop at elaboration, as PARAM=VALUE,...:message
LINT_REJECT_CASES := "NUM_LANES=3,AXI_DATA_W=128:rsl_venc: NUM_LANES = 3 needs AXI_DATA_W = 256" \
	"NUM_LANES=4:rsl_venc: NUM_LANES must be 2 or 3"

lint-reject:
	@for item in $(LINT_REJECT_CASES); do \
	  params=$${item%%:*}; message=$${item#*:}; \
	  echo "lint rsl_venc $$params is rejected"; \
	  sparams=""; for p in $${params//,/ }; do sparams="$$sparams -G $$p"; done; \
	  if output=$$($(SLANG) -q $(INCLUDES) -f $(RTL_LIST) -f $(MACRO_LIST) --top rsl_venc $$sparams 2>&1); then \
	    echo "lint: rsl_venc $$params elaborated"; exit 1; \
	  fi; \
	  echo "$$output" | grep -qF "$$message" || { echo "$$output" | head -n 5; echo "lint: no '$$message'"; exit 1; }; \
	done

lint-lib:
	@for item in $(LIB_LINT_CASES); do \
	  top=$${item%%:*}; params=$${item#*:}; \
	  echo "lint $$top $$params"; \
	  vparams=""; sparams=""; \
	  for p in $${params//,/ }; do vparams="$$vparams -G$$p"; sparams="$$sparams -G $$p"; done; \
	  $(VERILATOR) --lint-only --quiet -Wall $(LINT_WAIVERS) $(LIB_FILES) $(MACRO_FILES) --top-module $$top $$vparams; \
	  $(SLANG) -q -Wextra -Werror $(LIB_FILES) $(MACRO_FILES) --top $$top $$sparams; \
	done

lint-alpha:
	@for size in $(ALPHA_SIZES); do \
	  echo "lint rsl_alpha MAX_SLICE_MB=$$size"; \
	  $(VERILATOR) --lint-only --quiet -Wall $(INCLUDES) $(LINT_WAIVERS) -f $(RTL_LIST) -f $(MACRO_LIST) \
	    --top-module rsl_alpha -GMAX_SLICE_MB=$$size || exit 1; \
	  $(SLANG) -q -Wextra -Werror $(INCLUDES) -f $(RTL_LIST) -f $(MACRO_LIST) $(CHECKER_FILES) \
	    --top rsl_alpha -G MAX_SLICE_MB=$$size || exit 1; \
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
	@$(MAKE) --no-print-directory elab-lanes3
	@$(MAKE) --no-print-directory elab-alpha
	@echo "elab: clean"

elab-lanes3:
	@mkdir -p $(ELAB_LOG)
	@echo "elab: rsl_venc NUM_LANES=3 has no latch, initial value, loop, undriven or multiply driven net"
	$(YOSYS) -q -l $(ELAB_LOG)/rsl_venc_lanes3.log -p "read_slang -U SYNTHESIS $(INCLUDES) -f $(RTL_LIST) \
		-f $(MACRO_LIST) --top rsl_venc -G NUM_LANES=3 --blackboxed-module rsl_clkgate; \
		hierarchy -check -top rsl_venc; proc; flatten; \
		select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; select -assert-none a:init; \
		check -assert"

elab-alpha:
	@mkdir -p $(ELAB_LOG)
	@for size in $(ALPHA_SIZES); do \
	  echo "elab: rsl_alpha MAX_SLICE_MB=$$size has no latch, initial value, loop, undriven or multiply driven net"; \
	  $(YOSYS) -q -l $(ELAB_LOG)/rsl_alpha_$$size.log -p "read_slang -U SYNTHESIS $(INCLUDES) -f $(RTL_LIST) \
	    -f $(MACRO_LIST) --top rsl_alpha -G MAX_SLICE_MB=$$size --blackboxed-module rsl_clkgate; \
	    hierarchy -check -top rsl_alpha; proc; flatten; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; select -assert-none a:init; \
	    check -assert" || exit 1; \
	done

# Tests

TEST_FRAGMENTS := $(sort $(filter-out dv/coverage/%,$(wildcard dv/*/*.mk)))
# The top-level builds and sets take the longest, so they start first
TEST_TARGETS := test-tb $(filter-out test-tb,$(foreach fragment,$(TEST_FRAGMENTS),\
	test-$(basename $(notdir $(fragment)))))

# The model library comes first, because several fragments link it
include dv/model/model.mk
include $(filter-out dv/model/model.mk,$(TEST_FRAGMENTS))
include dv/coverage/coverage.mk

# Run every test target in one make, so shared prerequisites are built once. Under a
# make started with -j the targets share its job server; TEST_JOBS sets a count of
# its own. Each target's output is printed whole when it ends.
TEST_JOBS ?=
TEST_SYNC := $(if $(filter 1,$(TEST_JOBS)),none,target)

# The default build's top-level testbench is the longest single build, so it is made
# before the sub-make starts, beside the other CI targets rather than after them
test: $(MODEL_LIB) $(call tb_bin,default)
	@mkdir -p $(BUILD)/logs
	@echo "test: $(words $(TEST_TARGETS)) targets"
	@$(if $(TB_LANES_SETS),true,echo "test: SKIPPED the three-lane top-level sets on $(NPROC) cores (TB_LANES_SETS is empty)")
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
	SYNTH_WORK=$(abspath $(BUILD))/syn syn/synth/run.sh $(SYNTH_PARAMS)

# Netlist tests of a synthesized build (not in CI, after make synth)
#
# The whole netlist fits in neither simulator here, so each test takes the RTL top level
# and swaps a group of units for their netlists from the last make synth. A unit is named
# by module or instance, and BANK:INDEX names one counter of a counter bank. netlist-top
# runs five short bit-exact frames on each group's top level in Verilator, one of them
# interlaced and one with a proxy frame. netlist-reset starts each group's top level in Icarus from unknown state and
# checks that every VALID, READY and interrupt output is known after reset. Checkers stay only where their module
# is still RTL, because a bind to a module that has become a netlist finds no instance.
# Example: make netlist-top NETLIST_UNITS="rsl_csr rsl_pwr"
#
# NETLIST_PARAMS names the synthesized build, empty for the default build or NUM_LANES=3,
# and SYNTH_WORK the folder of its make synth. The three-lane build has its own frames,
# groups and output folder.
# Example: make netlist-reset NETLIST_PARAMS="NUM_LANES=3" SYNTH_WORK=../syn3/build/syn

NETLIST_PARAMS ?=
NETLIST_BUILD := $(if $(strip $(NETLIST_PARAMS)),$(if $(filter-out NUM_LANES=3,$(NETLIST_PARAMS)),unknown,lanes3),default)
NETLIST_LANES := $(if $(filter lanes3,$(NETLIST_BUILD)),3,2)
NETLIST_DIR := $(BUILD)/netlist$(if $(filter lanes3,$(NETLIST_BUILD)),-lanes3)
SYNTH_WORK ?= $(BUILD)/syn
CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
CELL_MODELS = $(sort $(wildcard $(CELL_DIR)/*_RVT_*.v)) $(CELL_DIR)/empty.v
NETLIST_PARTS := rsl_venc rsl_rcount_counter rsl_chain rsl_qpre rsl_ent rsl_dct_lane rsl_tokenize \
	rsl_qmul rsl_code
NETLIST_FILES = $(foreach part,$(NETLIST_PARTS),$(SYNTH_WORK)/$(part)/netlist_linked.v)

# Short bit-exact frames run on every netlist-top build
NETLIST_TB_TESTS_default := clip_422_sw8 clip_444_sw1 clip_alpha_422_sw4 clip_interlaced_422_sw2 \
	clip_proxy_422_sw4
NETLIST_TB_TESTS_lanes3 := frame_444 frame_444_sw1 frame_422 il_frame_444 alpha_frame_444 \
	proxy_frame_444
NETLIST_TB_TESTS ?= $(NETLIST_TB_TESTS_$(NETLIST_BUILD))
NETLIST_TEST_clip_422_sw8 := +test=clip +clip=testsrc2 +w=128 +h=64 +fmt=422 +rate=middle +sw=8 +seed=60
NETLIST_TEST_clip_444_sw1 := +test=clip +clip=mandelbrot +w=128 +h=64 +fmt=444 +rate=middle +sw=1 +seed=61
NETLIST_TEST_clip_alpha_422_sw4 := +test=clip +clip=testsrc2 +w=128 +h=64 +fmt=422 +rate=middle +sw=4 \
	+alpha=luma +seed=62
NETLIST_TEST_clip_interlaced_422_sw2 := +test=il_clip +clip=testsrc2 +w=128 +h=64 +fmt=422 \
	+rate=middle +sw=2 +fields=bottom +seed=63
NETLIST_TEST_clip_proxy_422_sw4 := +test=proxy_clip +clip=testsrc2 +w=128 +h=64 +fmt=422 +rate=middle \
	+sw=4 +seed=64

# Three-lane frames, those of the set lanes_frames that pass on that build's RTL. The
# testbench rounds every plane address and stride up to the 64 bytes that the build needs.
NETLIST_TEST_frame_444 := +test=clip +clip=testsrc2 +w=128 +h=64 +fmt=444 +sw=8 +seed=180
NETLIST_TEST_frame_444_sw1 := +test=clip +clip=mandelbrot +w=66 +h=32 +fmt=444 +sw=1 +seed=181
NETLIST_TEST_frame_422 := +test=clip +clip=testsrc2 +w=128 +h=64 +fmt=422 +sw=8 +seed=182
NETLIST_TEST_il_frame_444 := +test=il_clip +clip=testsrc2 +w=128 +h=64 +fmt=444 +sw=8 +seed=183
NETLIST_TEST_alpha_frame_444 := +test=alpha_clip +clip=testsrc2 +w=128 +h=64 +fmt=444 +sw=8 +seed=185
NETLIST_TEST_proxy_frame_444 := +test=proxy_clip +clip=testsrc2 +w=128 +h=64 +fmt=444 +sw=8 +seed=187

# Groups of units, comma-separated, each of which fits in one build within 5 GB here.
# NETLIST_UNITS on the command line runs one group of its own instead.
NETLIST_TOP_GROUPS_default := rsl_ent,rsl_csr,rsl_pwr rsl_quant,rsl_dct rsl_sbuf,rsl_pack,rsl_qsearch,rsl_fetch \
	rsl_alpha,rsl_proxy u_fine:0 u_coarse:0
NETLIST_RESET_GROUPS_default := rsl_ent,rsl_quant,rsl_dct \
	rsl_sbuf,rsl_pack,rsl_qsearch,rsl_fetch,rsl_csr,rsl_pwr,rsl_alpha,rsl_proxy u_coarse:0,u_fine:0
# The three-lane netlist has 4.48 million cells (201,067 in one counter), so its groups
# hold at most about 260,000 cells each. Of its netlist-top groups, those of rsl_sbuf,
# rsl_quant, rsl_ent with rsl_pwr, and a counter take 5.4 to 5.6 GB in Verilator.
NETLIST_TOP_GROUPS_lanes3 := rsl_ent,rsl_pwr rsl_quant rsl_sbuf rsl_dct rsl_pack,rsl_csr \
	rsl_alpha,rsl_proxy rsl_fetch,rsl_qsearch u_fine:0 u_coarse:0
NETLIST_RESET_GROUPS_lanes3 := rsl_ent,rsl_csr,rsl_pwr rsl_quant,rsl_qsearch,rsl_fetch rsl_sbuf,rsl_alpha \
	rsl_dct,rsl_pack rsl_proxy,u_coarse:0 u_fine:0
NETLIST_TOP_GROUPS ?= $(NETLIST_TOP_GROUPS_$(NETLIST_BUILD))
NETLIST_RESET_GROUPS ?= $(NETLIST_RESET_GROUPS_$(NETLIST_BUILD))
NETLIST_UNITS ?=
netlist_groups = $(if $(NETLIST_UNITS),$(subst $(eval) ,$(comma),$(strip $(NETLIST_UNITS))),$(1))
netlist_dir = $(NETLIST_DIR)/$(1)-$(subst :,-,$(subst $(comma),+,$(2)))
comma := ,

# Verilator takes the sequential cells from dv/netlist/asap7_seq.v
VERILATOR_CELL_MODELS = $(filter-out %_SEQ_RVT_TT_220101.v,$(CELL_MODELS)) dv/netlist/asap7_seq.v
NETLIST_SIM_OPT ?= -O0
NETLIST_SIM_FLAGS = --binary --timing --assert -j $(or $(JOBS),2) --x-initial unique --x-assign unique \
	-Wno-fatal -Wno-lint -Wno-style $(INCLUDES) $(LINT_WAIVERS) dv/netlist/netlist.vlt \
	-MAKEFLAGS "OPT_FAST=$(NETLIST_SIM_OPT) OPT_SLOW=-O0 OPT_GLOBAL=$(NETLIST_SIM_OPT)"
ICARUS_FLAGS := -g2012 -Irtl
NETLIST_RTL = $(filter-out rtl/rsl_venc.v,$(RTL_FILES))

.PHONY: netlist-test netlist-check netlist-top netlist-top-group netlist-reset netlist-reset-group \
	netlist-reset-counter netlist-rcount netlist-code

netlist-test:
	@status=0; \
	for target in netlist-reset netlist-top netlist-reset-counter netlist-code netlist-rcount; do \
	  $(MAKE) --no-print-directory $$target || { echo "netlist-test: $$target FAIL"; status=1; }; \
	done; \
	if [ $$status -eq 0 ]; then echo "netlist-test: PASS"; else echo "netlist-test: FAIL"; fi; \
	exit $$status

# Refuse to start without the cell models and the netlists of the last make synth, or on
# netlists of another lane count, whose counter input is 8 x 19 bits per lane
netlist-check:
	@test -n "$(FLOW_HOME)" || { echo "netlist: FAIL, FLOW_HOME is not set"; exit 1; }
	@test $(NETLIST_BUILD) != unknown || \
		{ echo "netlist: FAIL, NETLIST_PARAMS must be empty or NUM_LANES=3"; exit 1; }
	@for file in $(NETLIST_FILES) $(CELL_MODELS) $(VERILATOR_CELL_MODELS); do \
	  test -f $$file || { echo "netlist: FAIL, $$file is missing (run make synth)"; exit 1; }; \
	done
	@grep -q -F -x '  input [$(shell echo $$((8 * 19 * $(NETLIST_LANES) - 1))):0] s_mag;' \
		$(SYNTH_WORK)/rsl_rcount_counter/netlist_linked.v || { echo "netlist: FAIL, the netlists" \
		"in $(SYNTH_WORK) are not of a $(NETLIST_LANES)-lane build (NETLIST_PARAMS)"; exit 1; }
	@echo "netlist: $(NETLIST_BUILD) build, netlists in $(SYNTH_WORK), output in $(NETLIST_DIR)"

# Run every group, one after another, and report each unit
netlist-top netlist-reset: netlist-%: netlist-check
	@status=0; results=""; \
	for group in $(call netlist_groups,$(if $(filter top,$*),$(NETLIST_TOP_GROUPS),$(NETLIST_RESET_GROUPS))); do \
	  if $(MAKE) --no-print-directory netlist-$*-group NETLIST_GROUP=$$group; then \
	    verdict=PASS; \
	  else \
	    verdict=FAIL; status=1; \
	  fi; \
	  for unit in $${group//,/ }; do results="$$results\n  $$unit $$verdict"; done; \
	done; \
	echo -e "netlist-$*:$$results"; \
	exit $$status

NETLIST_GROUP ?=
NETLIST_TOP_DIR = $(call netlist_dir,top,$(NETLIST_GROUP))
NETLIST_RESET_DIR = $(call netlist_dir,reset,$(NETLIST_GROUP))

netlist-top-group: netlist-check $(TB_DPI_OBJ) $(TB_MODEL_LIB) tb-clips
	@mkdir -p $(NETLIST_TOP_DIR)
	@echo "netlist-top: $(NETLIST_GROUP) as netlists"
	python3 dv/netlist/netlist_units.py --netlist $(NETLIST_FILES) --units "$(NETLIST_GROUP)" \
		--out $(NETLIST_TOP_DIR)
	@echo "netlist-top: building the top-level testbench, log in $(NETLIST_TOP_DIR)/build.log"
	@start=$$SECONDS; \
	/usr/bin/time -v -o $(NETLIST_TOP_DIR)/build_time.txt \
	$(VERILATOR) $(NETLIST_SIM_FLAGS) -Idv/tb --top-module tb_rsl_venc $(addprefix -G,$(NETLIST_PARAMS)) \
		-f $(NETLIST_TOP_DIR)/netlist.f $(NETLIST_RTL) $(MACRO_FILES) $(VERILATOR_CELL_MODELS) \
		$(CHECKER_FILES) $(TB_SV) $(abspath $(TB_DPI_OBJ)) $(abspath $(TB_MODEL_LIB)) \
		-LDFLAGS -lm -Mdir $(NETLIST_TOP_DIR)/obj -o Vtb_rsl_venc > $(NETLIST_TOP_DIR)/build.log 2>&1 || \
		{ tail -n 40 $(NETLIST_TOP_DIR)/build.log; echo "netlist-top: FAIL, build stopped"; exit 1; }; \
	echo "netlist-top: built in $$((SECONDS - start)) s, at most $$(grep 'Maximum resident' \
		$(NETLIST_TOP_DIR)/build_time.txt | sed -E 's/.*: //') KB"
	@status=0; \
	run() { \
	  log=$(NETLIST_TOP_DIR)/run-$$1.log; start=$$SECONDS; \
	  echo "netlist-top: running $$1"; \
	  $(NETLIST_TOP_DIR)/obj/Vtb_rsl_venc $(SIM_RUN_FLAGS) $$2 +clipdir=$(TB_CLIPS) > $$log 2>&1 || true; \
	  if grep -q '^PASS' $$log; then \
	    echo "netlist-top: $$1 PASS in $$((SECONDS - start)) s ($(NETLIST_GROUP))"; \
	  else \
	    grep -m 5 -E 'FAIL|Error' $$log || true; \
	    echo "netlist-top: $$1 FAIL ($(NETLIST_GROUP)), see $$log"; status=1; \
	  fi; \
	}; \
	$(foreach test,$(NETLIST_TB_TESTS),run $(test) '$(NETLIST_TEST_$(test))';) \
	exit $$status

netlist-reset-group: netlist-check
	@mkdir -p $(NETLIST_RESET_DIR)
	@echo "netlist-reset: $(NETLIST_GROUP) as netlists, from unknown state in Icarus"
	python3 dv/netlist/netlist_units.py --netlist $(NETLIST_FILES) --units "$(NETLIST_GROUP)" \
		--out $(NETLIST_RESET_DIR)
	@echo "netlist-reset: compiling, log in $(NETLIST_RESET_DIR)/build.log"
	@start=$$SECONDS; \
	/usr/bin/time -v -o $(NETLIST_RESET_DIR)/build_time.txt \
	iverilog $(ICARUS_FLAGS) -o $(NETLIST_RESET_DIR)/reset.vvp -s tb_netlist_reset \
		-Ptb_netlist_reset.NUM_LANES=$(NETLIST_LANES) \
		dv/netlist/tb_netlist_reset.v -f $(NETLIST_RESET_DIR)/netlist.f $(NETLIST_RTL) \
		$(MACRO_FILES) $(CELL_MODELS) > $(NETLIST_RESET_DIR)/build.log 2>&1 || \
		{ tail -n 20 $(NETLIST_RESET_DIR)/build.log; echo "netlist-reset: FAIL, compile stopped"; exit 1; }; \
	echo "netlist-reset: compiled in $$((SECONDS - start)) s, at most $$(grep 'Maximum resident' \
		$(NETLIST_RESET_DIR)/build_time.txt | sed -E 's/.*: //') KB"
	@echo "netlist-reset: running"
	@/usr/bin/time -v -o $(NETLIST_RESET_DIR)/run_time.txt \
		vvp -n $(NETLIST_RESET_DIR)/reset.vvp > $(NETLIST_RESET_DIR)/run.log 2>&1 || true
	@cat $(NETLIST_RESET_DIR)/run.log
	@grep -q '^PASS' $(NETLIST_RESET_DIR)/run.log || { echo "netlist-reset: FAIL ($(NETLIST_GROUP))"; exit 1; }
	@echo "netlist-reset: PASS ($(NETLIST_GROUP))"

NETLIST_COUNTER_FILES = $(foreach part,rsl_rcount_counter rsl_tokenize rsl_chain rsl_code rsl_qmul,\
	$(SYNTH_WORK)/$(part)/netlist_linked.v)

netlist-reset-counter: netlist-check
	@mkdir -p $(NETLIST_DIR)
	@echo "netlist-reset-counter: compiling the counter netlist in Icarus"
	iverilog $(ICARUS_FLAGS) -o $(NETLIST_DIR)/counter_reset.vvp -s tb_counter_reset \
		-Ptb_counter_reset.NUM_LANES=$(NETLIST_LANES) \
		dv/netlist/tb_counter_reset.v $(NETLIST_COUNTER_FILES) $(CELL_MODELS) \
		> $(NETLIST_DIR)/counter_reset_build.log 2>&1 || \
		{ tail -n 20 $(NETLIST_DIR)/counter_reset_build.log; exit 1; }
	@echo "netlist-reset-counter: running"
	vvp -n $(NETLIST_DIR)/counter_reset.vvp 2>&1 | tee $(NETLIST_DIR)/counter_reset.log
	@grep -q '^PASS' $(NETLIST_DIR)/counter_reset.log

# The counter bank's own testbench with counter NETLIST_BANK_COUNTER as a netlist. All
# eight counter netlists (about 1.06 million cells) do not build in Verilator here. The
# bank testbench has two lanes only, so a three-lane counter netlist runs in the token
# path testbench at 24 lanes instead, beside that testbench's own RTL token path.
NETLIST_BANK_COUNTER ?= 0
NETLIST_RCOUNT_DIR := $(NETLIST_DIR)/rcount
NETLIST_RCOUNT_TB_default := tb_rsl_rcount
NETLIST_RCOUNT_TB_lanes3 := tb_rsl_token
NETLIST_RCOUNT_TB = $(NETLIST_RCOUNT_TB_$(NETLIST_BUILD))
NETLIST_RCOUNT_UNITS_default = --bank $(NETLIST_BANK_COUNTER)
NETLIST_RCOUNT_UNITS_lanes3 = --token dv/rcount/tb_rsl_token.sv
NETLIST_RCOUNT_SOURCES_default = -GNUM_COUNTERS=8 -f $(NETLIST_RCOUNT_DIR)/netlist.f \
	$(filter-out rtl/rsl_rcount.v,$(RCOUNT_RTL)) $(VERILATOR_CELL_MODELS) $(RCOUNT_CHECKERS) \
	dv/rcount/tb_rsl_rcount.sv $(RCOUNT_C)
NETLIST_RCOUNT_SOURCES_lanes3 = -GNUM_LANES=3 -f $(NETLIST_RCOUNT_DIR)/netlist.f \
	$(filter-out rtl/rsl_rcount_counter.v,$(TOKEN_RTL)) $(VERILATOR_CELL_MODELS) $(TOKEN_CHECKERS) \
	$(TOKEN_C)
NETLIST_RCOUNT_WHAT_default = counter $(NETLIST_BANK_COUNTER) of the bank
NETLIST_RCOUNT_WHAT_lanes3 = the 24-lane counter of the token path testbench

netlist-rcount: netlist-check $(MODEL_LIB)
	@mkdir -p $(NETLIST_RCOUNT_DIR)
	python3 dv/netlist/netlist_units.py --netlist $(NETLIST_FILES) $(NETLIST_RCOUNT_UNITS_$(NETLIST_BUILD)) \
		--out $(NETLIST_RCOUNT_DIR)
	@echo "netlist-rcount: building $(NETLIST_RCOUNT_TB), log in $(NETLIST_RCOUNT_DIR)/build.log"
	@start=$$SECONDS; \
	/usr/bin/time -v -o $(NETLIST_RCOUNT_DIR)/build_time.txt \
	$(VERILATOR) $(NETLIST_SIM_FLAGS) -Mdir $(NETLIST_RCOUNT_DIR)/obj --top-module $(NETLIST_RCOUNT_TB) \
		$(RCOUNT_CFLAGS) $(NETLIST_RCOUNT_SOURCES_$(NETLIST_BUILD)) $(abspath $(MODEL_LIB)) \
		> $(NETLIST_RCOUNT_DIR)/build.log 2>&1 || \
		{ tail -n 40 $(NETLIST_RCOUNT_DIR)/build.log; echo "netlist-rcount: FAIL, build stopped"; exit 1; }; \
	echo "netlist-rcount: built in $$((SECONDS - start)) s, at most $$(grep 'Maximum resident' \
		$(NETLIST_RCOUNT_DIR)/build_time.txt | sed -E 's/.*: //') KB"
	@echo "netlist-rcount: running"
	@status=0; start=$$SECONDS; \
	$(NETLIST_RCOUNT_DIR)/obj/V$(NETLIST_RCOUNT_TB) $(SIM_RUN_FLAGS) > $(NETLIST_RCOUNT_DIR)/run.log 2>&1 || status=1; \
	tail -n 5 $(NETLIST_RCOUNT_DIR)/run.log; \
	echo "netlist-rcount: ran in $$((SECONDS - start)) s"; \
	if [ $$status -ne 0 ] || ! grep -q ' passed, 0 failed$$' $(NETLIST_RCOUNT_DIR)/run.log; then \
	  echo "netlist-rcount: FAIL"; exit 1; \
	fi
	@echo "netlist-rcount: PASS ($(NETLIST_RCOUNT_WHAT_$(NETLIST_BUILD)))"

# The code length function's own testbench on its netlist
netlist-code: netlist-check $(MODEL_LIB)
	@mkdir -p $(NETLIST_DIR)/code
	@echo "netlist-code: building tb_rsl_code on the rsl_code netlist"
	$(VERILATOR) $(NETLIST_SIM_FLAGS) -Mdir $(NETLIST_DIR)/code --top-module tb_rsl_code \
		$(RCOUNT_CFLAGS) $(SYNTH_WORK)/rsl_code/netlist_linked.v $(VERILATOR_CELL_MODELS) \
		dv/rcount/tb_rsl_code.sv $(RCOUNT_C) $(abspath $(MODEL_LIB)) \
		> $(NETLIST_DIR)/code/build.log 2>&1 || { tail -n 40 $(NETLIST_DIR)/code/build.log; exit 1; }
	@echo "netlist-code: running"
	$(NETLIST_DIR)/code/Vtb_rsl_code $(SIM_RUN_FLAGS) 2>&1 | tee $(NETLIST_DIR)/code/run.log
	@grep -q ' passed, 0 failed$$' $(NETLIST_DIR)/code/run.log || { echo "netlist-code: FAIL"; exit 1; }
	@echo "netlist-code: PASS"

# Flops per clock region of the default and three-lane builds, the weights of the clock-enable
# duty (not in CI)

.PHONY: region-flops

region-flops:
	python3 syn/region_flops.py
	python3 syn/region_flops.py --out dv/tb/region_flops_lanes3.txt --work $(BUILD)/region_flops_lanes3 NUM_LANES=3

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
# Every test also runs on an unchanged copy and must pass there. A mutant's run stops at
# the first log line that begins with FAIL, a failed case. Mutant builds compile
# their C++ without optimization because the builds take far longer than the runs.
# They also leave out Verilator's precompiled header. GCC does not write the same header
# twice, and ccache hashes it into every file that includes it, so with it a copy would
# share no object file with its baseline.
# One copy runs per CPU, and the copies compile under the job server of the make that
# started them.

MUTANT_TARGETS := test-common test-csr test-dct test-fetch test-sbuf test-rcount test-qsearch \
	test-ent test-pack test-alpha test-proxy
MUTANT_PARALLEL ?= $(NPROC)
MUTANT_IDS ?=
MUTANT_LEAVE_OUT ?=

# The rows drawn on the three-lane lines run three-lane unit builds, whose eight baselines
# took about 5,300 s in one run beside other work, more than CI on 2 cores can take. make ci
# leaves them out and names each, and make mutants runs them.
MUTANT_THREE_LANE_ROWS := m61 m62 m63 m64 m65 m66 m67 m68 m69 m70 m71 m72
MUTANT_MODEL_FLAGS := -CFLAGS -I$(CURDIR)/dv/model
MUTANT_MAKE_ARGS := JOBS= SIM_OPT=-O0 OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 COVERAGE_FLAGS= \
	'SIM_MAKE_VARS=VK_PCH_I_FAST= VK_PCH_I_SLOW=' \
	'ENT_CFLAGS=$(MUTANT_MODEL_FLAGS)' 'RCOUNT_CFLAGS=$(MUTANT_MODEL_FLAGS)' \
	'QSEARCH_CFLAGS=$(MUTANT_MODEL_FLAGS)'

.PHONY: mutants

mutants: $(MODEL_LIB)
	python3 tools/mutants.py run $(MUTANT_IDS) --build $(BUILD) --parallel $(MUTANT_PARALLEL) \
		--make-args "$(MUTANT_MAKE_ARGS)" --targets "$(MUTANT_TARGETS)" --leave-out "$(MUTANT_LEAVE_OUT)"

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
# Example: make pnr PNR_BLOCKS="rsl_csr rsl_proxy"
# The include is optional because the mutant copies hold no syn/.

-include syn/pnr/pnr.mk
