# Quantizer and entropy coder tests, on two lanes and on three

ENT_DIR := $(BUILD)/ent
ENT_MODEL_LIB := $(MODEL_LIB)
ENT_LIB_RTL := rtl/rsl_fifo.v rtl/rsl_skid.v rtl/rsl_clkgate.v
ENT_RTL := $(ENT_LIB_RTL) rtl/rsl_tokenize.v rtl/rsl_chain.v rtl/rsl_code.v \
	rtl/rsl_ent_pack.v rtl/rsl_ent_word.v rtl/rsl_ent.v
QUANT_RTL := $(ENT_LIB_RTL) rtl/rsl_rw_rom.v rtl/rsl_rs_rom.v rtl/rsl_qpre.v rtl/rsl_qmul.v \
	rtl/rsl_quant.v
ENT_HEADERS := rtl/rsl_defs.vh rtl/rsl_lanes.vh rtl/rsl_token.vh
ENT_CHECKERS := dv/checkers/rsl_fifo_chk.sv dv/checkers/rsl_skid_chk.sv dv/checkers/rsl_ent_chk.sv
QUANT_CHECKERS := dv/checkers/rsl_fifo_chk.sv dv/checkers/rsl_quant_chk.sv
ENT_C := dv/ent/tb_ent.c
ENT_CFLAGS := -CFLAGS -I$(CURDIR)/dv/model

.PHONY: test-ent

# Build one testbench at one lane count: unit, folder, NUM_LANES, RTL, checkers
define ent_build
$(2)/Vtb_rsl_$(1): $(4) $(ENT_HEADERS) $(5) dv/ent/tb_rsl_$(1).sv $(ENT_C) $(ENT_MODEL_LIB)
	@echo "build tb_rsl_$(1), $(3) lanes"
	@mkdir -p $(2)
	$$(VERILATOR) $$(SIM_FLAGS) -Mdir $(2) --top-module tb_rsl_$(1) -GNUM_LANES=$(3) $(ENT_CFLAGS) \
		$(4) $(5) dv/ent/tb_rsl_$(1).sv $(ENT_C) $(ENT_MODEL_LIB) > $(2)/build.log
endef

$(eval $(call ent_build,ent,$(ENT_DIR)/ent,2,$(ENT_RTL),$(ENT_CHECKERS)))
$(eval $(call ent_build,ent,$(ENT_DIR)/ent_lanes3,3,$(ENT_RTL),$(ENT_CHECKERS)))
$(eval $(call ent_build,quant,$(ENT_DIR)/quant,2,$(QUANT_RTL),$(QUANT_CHECKERS)))
$(eval $(call ent_build,quant,$(ENT_DIR)/quant_lanes3,3,$(QUANT_RTL),$(QUANT_CHECKERS)))

# Builds under test: the quantizer and the coder at two lanes and at three. A mutant row
# names the one build that its run needs.
ENT_BUILDS ?= quant quant_lanes3 ent ent_lanes3
ENT_BINARY_quant := $(ENT_DIR)/quant/Vtb_rsl_quant
ENT_BINARY_quant_lanes3 := $(ENT_DIR)/quant_lanes3/Vtb_rsl_quant
ENT_BINARY_ent := $(ENT_DIR)/ent/Vtb_rsl_ent
ENT_BINARY_ent_lanes3 := $(ENT_DIR)/ent_lanes3/Vtb_rsl_ent
ENT_COVERAGE_quant := $(ENT_DIR)/quant/coverage.dat
ENT_COVERAGE_quant_lanes3 := $(ENT_DIR)/quant/coverage_lanes3.dat
ENT_COVERAGE_ent := $(ENT_DIR)/ent/coverage.dat
ENT_COVERAGE_ent_lanes3 := $(ENT_DIR)/ent/coverage_lanes3.dat

define ent_run
@echo "test-ent: $(1)"
$(ENT_BINARY_$(1)) $(SIM_RUN_FLAGS) $(call coverage_file,$(ENT_COVERAGE_$(1)))

endef

test-ent: $(foreach build,$(ENT_BUILDS),$(ENT_BINARY_$(build)))
	$(foreach build,$(ENT_BUILDS),$(call ent_run,$(build)))

# Equivalence of both units at default parameters with their RTL before the three-lane
# build, by eqy (not in CI, needs the git history)
ENT_EQUIV_DIR := $(ENT_DIR)/equiv
ENT_EQUIV_BASE := 1069bbd
ENT_EQUIV_FILES := rsl_ent.v rsl_ent_pack.v rsl_ent_word.v rsl_tokenize.v rsl_chain.v rsl_code.v \
	rsl_quant.v rsl_qpre.v rsl_qmul.v rsl_rs_rom.v rsl_rw_rom.v rsl_fifo.v rsl_skid.v \
	rsl_defs.vh rsl_token.vh

.PHONY: equiv-ent

equiv-ent:
	@command -v eqy >/dev/null || { echo "equiv-ent: eqy is not on PATH"; exit 1; }
	@mkdir -p $(ENT_EQUIV_DIR)/gold
	@echo "equiv-ent: rsl_ent and rsl_quant against commit $(ENT_EQUIV_BASE)"
	for file in $(ENT_EQUIV_FILES); do \
	  git show $(ENT_EQUIV_BASE):rtl/$$file > $(ENT_EQUIV_DIR)/gold/$$file || exit 1; \
	done
	@status=0; \
	for unit in ent quant; do \
	  echo "equiv-ent: rsl_$$unit"; \
	  sed 's|@GOLD@|$(ENT_EQUIV_DIR)/gold|g' dv/ent/rsl_$${unit}_equiv.eqy > $(ENT_EQUIV_DIR)/rsl_$$unit.eqy; \
	  eqy -f -d $(ENT_EQUIV_DIR)/work_$$unit -j $(or $(JOBS),2) $(ENT_EQUIV_DIR)/rsl_$$unit.eqy \
	    > $(ENT_EQUIV_DIR)/eqy_$$unit.log 2>&1 || tail -20 $(ENT_EQUIV_DIR)/eqy_$$unit.log; \
	  echo "equiv-ent: rsl_$$unit, $$(grep -c 'Proved equivalence of partition' $(ENT_EQUIV_DIR)/eqy_$$unit.log) partitions proved equal"; \
	  if grep -q "DONE (PASS" $(ENT_EQUIV_DIR)/eqy_$$unit.log; then echo "equiv-ent: rsl_$$unit PASS"; \
	  else echo "equiv-ent: rsl_$$unit FAIL"; status=1; fi; \
	done; \
	exit $$status
