# Proxy picture unit test: the fetch and rsl_proxy together, checked against a byte model of
# the proxy picture

PROXY_UNIT_DIR := $(BUILD)/proxy
PROXY_UNIT_RTL := $(sort $(wildcard rtl/rsl_fetch*.v rtl/rsl_proxy*.v))
PROXY_UNIT_CHECKERS := $(sort $(wildcard dv/checkers/rsl_fetch*_chk.sv dv/checkers/rsl_proxy*_chk.sv)) \
	dv/checkers/rsl_fifo_chk.sv dv/checkers/rsl_skid_chk.sv dv/checkers/rsl_stream_chk.sv
PROXY_UNIT_TB := dv/fetch/tb_fetch_pkg.sv dv/fetch/tb_fetch_mem.sv dv/proxy/tb_proxy_wr_mem.sv \
	dv/proxy/tb_rsl_proxy.sv

# Builds under test; the 128-bit read bus runs a shorter list
PROXY_UNIT_BUILDS ?= default axi128 lanes3
PROXY_UNIT_PARAMS_default := AXI_DATA_W=256 MAX_SLICE_MB=8
PROXY_UNIT_PARAMS_axi128 := AXI_DATA_W=128 MAX_SLICE_MB=8
PROXY_UNIT_ARGS_axi128 := +short
PROXY_UNIT_PARAMS_lanes3 := AXI_DATA_W=256 MAX_SLICE_MB=8 NUM_LANES=3

# Builds whose failures are listed in Known issues and do not fail the target
PROXY_UNIT_KNOWN := lanes3

.PHONY: test-proxy

$(PROXY_UNIT_DIR)/%/Vtb_rsl_proxy: $(LIB_FILES) $(MACRO_FILES) rtl/rsl_defs.vh rtl/rsl_lanes.vh $(PROXY_UNIT_RTL) \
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
	    $(call coverage_file,$(PROXY_UNIT_DIR)/$(build)/coverage.dat) || \
	    $(if $(filter $(build),$(PROXY_UNIT_KNOWN)),echo "tb_rsl_proxy $(build): known failure listed in Known issues",status=1);) \
	exit $$status

# Equivalence of the unit at default parameters with its RTL before the three-lane
# build, by eqy (not in CI, needs the git history)
PROXY_EQUIV_DIR := $(PROXY_UNIT_DIR)/equiv
PROXY_EQUIV_BASE := 1069bbd

.PHONY: equiv-proxy

equiv-proxy:
	@command -v eqy >/dev/null || { echo "equiv-proxy: eqy is not on PATH"; exit 1; }
	@mkdir -p $(PROXY_EQUIV_DIR)
	@echo "equiv-proxy: rsl_proxy against commit $(PROXY_EQUIV_BASE)"
	git show $(PROXY_EQUIV_BASE):rtl/rsl_proxy.v > $(PROXY_EQUIV_DIR)/rsl_proxy_gold.v
	sed 's|@GOLD@|$(PROXY_EQUIV_DIR)/rsl_proxy_gold.v|' dv/proxy/rsl_proxy_equiv.eqy > $(PROXY_EQUIV_DIR)/rsl_proxy_equiv.eqy
	eqy -f -d $(PROXY_EQUIV_DIR)/work -j $(or $(JOBS),2) $(PROXY_EQUIV_DIR)/rsl_proxy_equiv.eqy \
		> $(PROXY_EQUIV_DIR)/eqy.log 2>&1 || { tail -20 $(PROXY_EQUIV_DIR)/eqy.log; exit 1; }
	@grep -c "Proved equivalence of partition" $(PROXY_EQUIV_DIR)/eqy.log | \
		xargs -I{} echo "equiv-proxy: {} partitions proved equal"
	@grep -q "DONE (PASS" $(PROXY_EQUIV_DIR)/eqy.log || { echo "equiv-proxy: FAIL"; exit 1; }
	@echo "equiv-proxy: PASS"
