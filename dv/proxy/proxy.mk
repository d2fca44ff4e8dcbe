# Proxy picture unit test: the fetch and rsl_proxy together

PROXY_DIR := $(BUILD)/proxy
PROXY_RTL := $(sort $(wildcard rtl/rsl_fetch*.v rtl/rsl_proxy*.v))
PROXY_CHECKERS := $(sort $(wildcard dv/checkers/rsl_fetch*_chk.sv dv/checkers/rsl_proxy*_chk.sv)) \
	dv/checkers/rsl_fifo_chk.sv dv/checkers/rsl_skid_chk.sv dv/checkers/rsl_stream_chk.sv
PROXY_TB := dv/fetch/tb_fetch_pkg.sv dv/fetch/tb_fetch_mem.sv dv/proxy/tb_proxy_wr_mem.sv \
	dv/proxy/tb_proxy.sv

# Builds under test; the 128-bit read bus runs a shorter list
PROXY_BUILDS := default axi128
PROXY_PARAMS_default := AXI_DATA_W=256 MAX_SLICE_MB=8
PROXY_PARAMS_axi128 := AXI_DATA_W=128 MAX_SLICE_MB=8
PROXY_ARGS_axi128 := +short

.PHONY: test-proxy

$(PROXY_DIR)/%/Vtb_proxy: $(LIB_FILES) $(MACRO_FILES) rtl/rsl_defs.vh $(PROXY_RTL) $(PROXY_CHECKERS) \
		$(PROXY_TB)
	@echo "build tb_proxy $* ($(PROXY_PARAMS_$*))"
	@mkdir -p $(PROXY_DIR)/$*
	$(VERILATOR) $(SIM_FLAGS) -Mdir $(PROXY_DIR)/$* --top-module tb_proxy \
		$(addprefix -G,$(PROXY_PARAMS_$*)) $(LIB_FILES) $(MACRO_FILES) $(PROXY_RTL) \
		$(PROXY_CHECKERS) $(PROXY_TB) > $(PROXY_DIR)/$*/build.log 2>&1 || \
		{ tail -40 $(PROXY_DIR)/$*/build.log; exit 1; }

test-proxy: $(foreach build,$(PROXY_BUILDS),$(PROXY_DIR)/$(build)/Vtb_proxy)
	@status=0; \
	for build in $(PROXY_BUILDS); do \
	  echo "run tb_proxy $$build"; \
	  $(PROXY_DIR)/$$build/Vtb_proxy $(SIM_RUN_FLAGS) $(PROXY_ARGS_$$build) \
	    $(call coverage_file,$(PROXY_DIR)/$$build/coverage.dat) || status=1; \
	done; \
	exit $$status
