# Front-end throughput test: fetch, DCT and slice buffers

FRONT_DIR := $(BUILD)/front
FRONT_RTL := $(LIB_FILES) $(sort $(wildcard rtl/rsl_fetch*.v rtl/rsl_dct*.v rtl/rsl_scan*.v \
	rtl/rsl_sbuf*.v))
FRONT_CHECKERS := $(sort $(wildcard dv/checkers/rsl_fetch*_chk.sv dv/checkers/rsl_dct*_chk.sv \
	dv/checkers/rsl_sbuf*_chk.sv dv/checkers/rsl_fifo_chk.sv dv/checkers/rsl_skid_chk.sv))
FRONT_TB := dv/fetch/tb_fetch_pkg.sv dv/fetch/tb_fetch_mem.sv dv/front/tb_front.sv

.PHONY: test-front

$(FRONT_DIR)/Vtb_front: $(FRONT_RTL) rtl/rsl_defs.vh $(MACRO_FILES) $(FRONT_CHECKERS) $(FRONT_TB)
	@echo "build tb_front"
	@mkdir -p $(FRONT_DIR)
	$(VERILATOR) $(SIM_FLAGS) -Mdir $(FRONT_DIR) --top-module tb_front $(FRONT_RTL) \
		$(MACRO_FILES) $(FRONT_CHECKERS) $(FRONT_TB) > $(FRONT_DIR)/build.log 2>&1 || \
		{ tail -40 $(FRONT_DIR)/build.log; exit 1; }

test-front: $(FRONT_DIR)/Vtb_front
	$(FRONT_DIR)/Vtb_front $(SIM_RUN_FLAGS) $(call coverage_file,$(FRONT_DIR)/coverage.dat)
