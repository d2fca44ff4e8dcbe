# Quantizer and entropy coder tests

ENT_DIR := $(BUILD)/ent
ENT_MODEL_LIB := $(MODEL_LIB)
ENT_LIB_RTL := rtl/rsl_fifo.v rtl/rsl_skid.v rtl/rsl_clkgate.v
ENT_RTL := $(ENT_LIB_RTL) rtl/rsl_tokenize.v rtl/rsl_chain.v rtl/rsl_code.v \
	rtl/rsl_ent_pack.v rtl/rsl_ent_word.v rtl/rsl_ent.v
QUANT_RTL := $(ENT_LIB_RTL) rtl/rsl_rw_rom.v rtl/rsl_rs_rom.v rtl/rsl_qpre.v rtl/rsl_qmul.v \
	rtl/rsl_quant.v
ENT_CHECKERS := dv/checkers/rsl_fifo_chk.sv dv/checkers/rsl_skid_chk.sv dv/checkers/rsl_ent_chk.sv
QUANT_CHECKERS := dv/checkers/rsl_fifo_chk.sv dv/checkers/rsl_quant_chk.sv
ENT_C := dv/ent/tb_ent.c
ENT_CFLAGS := -CFLAGS -I$(CURDIR)/dv/model

.PHONY: test-ent

$(ENT_DIR)/ent/Vtb_rsl_ent: $(ENT_RTL) rtl/rsl_defs.vh rtl/rsl_lanes.vh rtl/rsl_token.vh $(ENT_CHECKERS) \
		dv/ent/tb_rsl_ent.sv $(ENT_C) $(ENT_MODEL_LIB)
	@echo "build tb_rsl_ent"
	@mkdir -p $(ENT_DIR)/ent
	$(VERILATOR) $(SIM_FLAGS) -Mdir $(ENT_DIR)/ent --top-module tb_rsl_ent $(ENT_CFLAGS) \
		$(ENT_RTL) $(ENT_CHECKERS) dv/ent/tb_rsl_ent.sv $(ENT_C) $(ENT_MODEL_LIB) \
		> $(ENT_DIR)/ent/build.log

$(ENT_DIR)/quant/Vtb_rsl_quant: $(QUANT_RTL) rtl/rsl_defs.vh rtl/rsl_lanes.vh rtl/rsl_token.vh \
		$(QUANT_CHECKERS) \
		dv/ent/tb_rsl_quant.sv $(ENT_C) $(ENT_MODEL_LIB)
	@echo "build tb_rsl_quant"
	@mkdir -p $(ENT_DIR)/quant
	$(VERILATOR) $(SIM_FLAGS) -Mdir $(ENT_DIR)/quant --top-module tb_rsl_quant $(ENT_CFLAGS) \
		$(QUANT_RTL) $(QUANT_CHECKERS) dv/ent/tb_rsl_quant.sv $(ENT_C) $(ENT_MODEL_LIB) \
		> $(ENT_DIR)/quant/build.log

test-ent: $(ENT_DIR)/quant/Vtb_rsl_quant $(ENT_DIR)/ent/Vtb_rsl_ent
	$(ENT_DIR)/quant/Vtb_rsl_quant $(SIM_RUN_FLAGS) $(call coverage_file,$(ENT_DIR)/quant/coverage.dat)
	$(ENT_DIR)/ent/Vtb_rsl_ent $(SIM_RUN_FLAGS) $(call coverage_file,$(ENT_DIR)/ent/coverage.dat)
