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

test-ent: $(ENT_DIR)/quant/Vtb_rsl_quant $(ENT_DIR)/quant_lanes3/Vtb_rsl_quant \
		$(ENT_DIR)/ent/Vtb_rsl_ent $(ENT_DIR)/ent_lanes3/Vtb_rsl_ent
	@echo "test-ent: quantizer, two lanes"
	$(ENT_DIR)/quant/Vtb_rsl_quant $(SIM_RUN_FLAGS) $(call coverage_file,$(ENT_DIR)/quant/coverage.dat)
	@echo "test-ent: quantizer, three lanes"
	$(ENT_DIR)/quant_lanes3/Vtb_rsl_quant $(SIM_RUN_FLAGS) $(call coverage_file,$(ENT_DIR)/quant/coverage_lanes3.dat)
	@echo "test-ent: coder, two lanes"
	$(ENT_DIR)/ent/Vtb_rsl_ent $(SIM_RUN_FLAGS) $(call coverage_file,$(ENT_DIR)/ent/coverage.dat)
	@echo "test-ent: coder, three lanes"
	$(ENT_DIR)/ent_lanes3/Vtb_rsl_ent $(SIM_RUN_FLAGS) $(call coverage_file,$(ENT_DIR)/ent/coverage_lanes3.dat)
