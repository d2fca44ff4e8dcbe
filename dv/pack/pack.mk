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

test-pack: $(PACK_DIR)/w256/Vtb_pack $(PACK_DIR)/w128/Vtb_pack
	$(PACK_DIR)/w256/Vtb_pack $(SIM_RUN_FLAGS) +seed=1 \
		$(call coverage_file,$(PACK_DIR)/w256/coverage-1.dat)
	$(PACK_DIR)/w256/Vtb_pack $(SIM_RUN_FLAGS) +seed=2 \
		$(call coverage_file,$(PACK_DIR)/w256/coverage-2.dat)
	$(PACK_DIR)/w128/Vtb_pack $(SIM_RUN_FLAGS) +seed=1 \
		$(call coverage_file,$(PACK_DIR)/w128/coverage-1.dat)
	$(PACK_DIR)/w128/Vtb_pack $(SIM_RUN_FLAGS) +seed=2 \
		$(call coverage_file,$(PACK_DIR)/w128/coverage-2.dat)
