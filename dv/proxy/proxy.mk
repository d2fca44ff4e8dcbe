# Proxy picture unit test: the fetch and rsl_proxy together, checked against a byte model of
# the proxy picture

PROXY_UNIT_DIR := $(BUILD)/proxy
PROXY_UNIT_RTL := $(sort $(wildcard rtl/rsl_fetch*.v rtl/rsl_proxy*.v))
PROXY_UNIT_CHECKERS := $(sort $(wildcard dv/checkers/rsl_fetch*_chk.sv dv/checkers/rsl_proxy*_chk.sv)) \
	dv/checkers/rsl_fifo_chk.sv dv/checkers/rsl_skid_chk.sv dv/checkers/rsl_stream_chk.sv
PROXY_UNIT_TB := dv/fetch/tb_fetch_pkg.sv dv/fetch/tb_fetch_mem.sv dv/proxy/tb_proxy_wr_mem.sv \
	dv/proxy/tb_rsl_proxy.sv

# Builds under test; the 128-bit read bus runs a shorter list
PROXY_UNIT_BUILDS := default axi128
PROXY_UNIT_PARAMS_default := AXI_DATA_W=256 MAX_SLICE_MB=8
PROXY_UNIT_PARAMS_axi128 := AXI_DATA_W=128 MAX_SLICE_MB=8
PROXY_UNIT_ARGS_axi128 := +short

.PHONY: test-proxy

$(PROXY_UNIT_DIR)/%/Vtb_rsl_proxy: $(LIB_FILES) $(MACRO_FILES) rtl/rsl_defs.vh $(PROXY_UNIT_RTL) \
		$(PROXY_UNIT_CHECKERS) $(PROXY_UNIT_TB)
	@echo "build tb_rsl_proxy $* ($(PROXY_UNIT_PARAMS_$*))"
	@mkdir -p $(PROXY_UNIT_DIR)/$*
	$(VERILATOR) $(SIM_FLAGS) -Mdir $(PROXY_UNIT_DIR)/$* --top-module tb_rsl_proxy \
		$(addprefix -G,$(PROXY_UNIT_PARAMS_$*)) $(LIB_FILES) $(MACRO_FILES) $(PROXY_UNIT_RTL) \
		$(PROXY_UNIT_CHECKERS) $(PROXY_UNIT_TB) > $(PROXY_UNIT_DIR)/$*/build.log 2>&1 || \
		{ tail -40 $(PROXY_UNIT_DIR)/$*/build.log; exit 1; }

test-proxy: $(foreach build,$(PROXY_UNIT_BUILDS),$(PROXY_UNIT_DIR)/$(build)/Vtb_rsl_proxy)
	@status=0; \
	$(foreach build,$(PROXY_UNIT_BUILDS),echo "run tb_rsl_proxy $(build)"; \
	  $(PROXY_UNIT_DIR)/$(build)/Vtb_rsl_proxy $(SIM_RUN_FLAGS) $(PROXY_UNIT_ARGS_$(build)) \
	    $(call coverage_file,$(PROXY_UNIT_DIR)/$(build)/coverage.dat) || status=1;) \
	exit $$status
