# Front-end throughput test: fetch, DCT and slice buffers

FRONT_DIR := $(BUILD)/front
FRONT_RTL := $(LIB_FILES) $(sort $(wildcard rtl/rsl_fetch*.v rtl/rsl_dct*.v rtl/rsl_scan*.v \
	rtl/rsl_sbuf*.v))
FRONT_CHECKERS := $(sort $(wildcard dv/checkers/rsl_fetch*_chk.sv dv/checkers/rsl_dct*_chk.sv \
	dv/checkers/rsl_sbuf*_chk.sv dv/checkers/rsl_fifo_chk.sv dv/checkers/rsl_skid_chk.sv))
FRONT_TB := dv/fetch/tb_fetch_pkg.sv dv/fetch/tb_fetch_mem.sv dv/front/tb_front.sv

# FRONT_LANES=3 makes test-front run the three-lane build (512-bit read bus), which
# test-front-lanes3 also runs. Its folder sits beside the default one, not inside it,
# so make coverage never merges its data.
FRONT_LANES ?= 2
FRONT_LANES3_DIR := $(BUILD)/front-lanes3
front_dir = $(if $(filter 3,$(1)),$(FRONT_LANES3_DIR),$(FRONT_DIR))

.PHONY: test-front test-front-lanes3

$(FRONT_DIR)/Vtb_front: $(FRONT_RTL) rtl/rsl_defs.vh $(MACRO_FILES) $(FRONT_CHECKERS) $(FRONT_TB)
	@echo "build tb_front"
	@mkdir -p $(FRONT_DIR)
	$(VERILATOR) $(SIM_FLAGS) -Mdir $(FRONT_DIR) --top-module tb_front $(FRONT_RTL) \
		$(MACRO_FILES) $(FRONT_CHECKERS) $(FRONT_TB) > $(FRONT_DIR)/build.log 2>&1 || \
		{ tail -40 $(FRONT_DIR)/build.log; exit 1; }

$(FRONT_LANES3_DIR)/Vtb_front: $(FRONT_RTL) rtl/rsl_defs.vh rtl/rsl_lanes.vh $(MACRO_FILES) \
		$(FRONT_CHECKERS) $(FRONT_TB)
	@echo "build tb_front NUM_LANES=3"
	@mkdir -p $(FRONT_LANES3_DIR)
	$(VERILATOR) $(SIM_FLAGS) -Mdir $(FRONT_LANES3_DIR) --top-module tb_front -GNUM_LANES=3 \
		$(FRONT_RTL) $(MACRO_FILES) $(FRONT_CHECKERS) $(FRONT_TB) > $(FRONT_LANES3_DIR)/build.log 2>&1 || \
		{ tail -40 $(FRONT_LANES3_DIR)/build.log; exit 1; }

test-front: $(call front_dir,$(FRONT_LANES))/Vtb_front
	$(call front_dir,$(FRONT_LANES))/Vtb_front $(SIM_RUN_FLAGS) \
		$(call coverage_file,$(call front_dir,$(FRONT_LANES))/coverage.dat)

# Not in make test (see the verification guide, section Front test on three lanes)
test-front-lanes3: $(FRONT_LANES3_DIR)/Vtb_front
	$(FRONT_LANES3_DIR)/Vtb_front $(SIM_RUN_FLAGS) $(call coverage_file,$(FRONT_LANES3_DIR)/coverage.dat)
