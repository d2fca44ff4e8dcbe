# Register block tests

CSR_DIR := $(BUILD)/csr
CSR_RTL := rtl/rsl_fifo.v rtl/rsl_spram_tile.v rtl/rsl_spram.v rtl/rsl_csr_check.v rtl/rsl_csr_proxy.v \
	rtl/rsl_csr_regs.v rtl/rsl_csr_queue.v rtl/rsl_csr_frame.v rtl/rsl_csr_result.v rtl/rsl_csr.v rtl/rsl_pwr.v
CSR_CHECKERS := dv/checkers/rsl_fifo_chk.sv dv/checkers/rsl_csr_chk.sv dv/checkers/rsl_pwr_chk.sv
CSR_TB := dv/csr/tb_rsl_csr.sv

# Builds under test: the default, and the three-lane build with its 512-bit read master.
# Each has a folder of its own beside the other, because a Verilator build nested in
# another's folder lost its precompiled header when both built at once.
CSR_BUILDS ?= default lanes3
CSR_PARAMS_default :=
CSR_PARAMS_lanes3 := NUM_LANES=3 RD_DATA_W=512
csr_dir = $(CSR_DIR)/$(1)

.PHONY: test-csr

define CSR_BUILD_RULE
$(call csr_dir,$(1))/Vtb_rsl_csr: $(CSR_RTL) $(MACRO_FILES) $(CSR_CHECKERS) $(CSR_TB) rtl/rsl_defs.vh
	@echo "build tb_rsl_csr $(1) ($(or $(CSR_PARAMS_$(1)),default parameters))"
	@mkdir -p $(call csr_dir,$(1))
	$(VERILATOR) $(SIM_FLAGS) -Mdir $(call csr_dir,$(1)) --top-module tb_rsl_csr \
		$(addprefix -G,$(CSR_PARAMS_$(1))) $(CSR_RTL) $(MACRO_FILES) $(CSR_CHECKERS) $(CSR_TB) \
		> $(call csr_dir,$(1))/build.log
endef

$(foreach build,$(CSR_BUILDS),$(eval $(call CSR_BUILD_RULE,$(build))))

test-csr: $(foreach build,$(CSR_BUILDS),$(call csr_dir,$(build))/Vtb_rsl_csr)
	@status=0; \
	for build in $(CSR_BUILDS); do \
	  dir=$(CSR_DIR)/$$build; \
	  echo "run tb_rsl_csr $$build"; \
	  $$dir/Vtb_rsl_csr $(SIM_RUN_FLAGS) $(call coverage_file,$$dir/coverage.dat) || status=1; \
	done; \
	exit $$status
