# rsl_pack unit tests

PACK_DIR := $(BUILD)/pack
PACK_RTL := rtl/rsl_pack.v rtl/rsl_pack_wr.v rtl/rsl_fifo.v rtl/rsl_clkgate.v
PACK_TB := dv/checkers/rsl_pack_chk.sv dv/checkers/rsl_pack_wr_chk.sv dv/pack/tb_pack.sv

.PHONY: test-pack

$(PACK_DIR)/w256/Vtb_pack: $(PACK_RTL) $(PACK_TB) rtl/rsl_defs.vh
	@echo "build tb_pack, 256-bit write master"
	@mkdir -p $(PACK_DIR)/w256
	$(VERILATOR) $(SIM_FLAGS) -Mdir $(PACK_DIR)/w256 --top-module tb_pack $(PACK_RTL) $(PACK_TB) \
		> $(PACK_DIR)/w256/build.log

$(PACK_DIR)/w128/Vtb_pack: $(PACK_RTL) $(PACK_TB) rtl/rsl_defs.vh
	@echo "build tb_pack, 128-bit write master"
	@mkdir -p $(PACK_DIR)/w128
	$(VERILATOR) $(SIM_FLAGS) -GAXI_DATA_W=128 -Mdir $(PACK_DIR)/w128 --top-module tb_pack \
		$(PACK_RTL) $(PACK_TB) > $(PACK_DIR)/w128/build.log

# Builds under test, two seeds each. A mutant row names the one build that its run needs.
PACK_BUILDS ?= w256 w128

define pack_run
$(PACK_DIR)/$(1)/Vtb_pack $(SIM_RUN_FLAGS) +seed=$(2) $(call coverage_file,$(PACK_DIR)/$(1)/coverage-$(2).dat)

endef

test-pack: $(foreach build,$(PACK_BUILDS),$(PACK_DIR)/$(build)/Vtb_pack)
	$(foreach build,$(PACK_BUILDS),$(foreach seed,1 2,$(call pack_run,$(build),$(seed))))
