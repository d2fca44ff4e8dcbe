# Tile fetch unit test

FETCH_DIR := $(BUILD)/fetch
FETCH_RTL := rtl/rsl_fetch_walk.v rtl/rsl_fetch_ring.v rtl/rsl_fetch_seq.v rtl/rsl_fetch_fmt.v \
	rtl/rsl_fetch_alpha.v rtl/rsl_fetch_rd.v rtl/rsl_fetch.v
FETCH_CHECKERS := dv/checkers/rsl_fetch_chk.sv dv/checkers/rsl_fifo_chk.sv
FETCH_TB := dv/fetch/tb_fetch_pkg.sv dv/fetch/tb_fetch_mem.sv dv/fetch/tb_fetch_cover.sv \
	dv/fetch/tb_fetch.sv

# Builds under test, the last with three lanes and the 512-bit read master
FETCH_BUILDS ?= default slice1 axi128 lanes3
FETCH_PARAMS_default := AXI_DATA_W=256 MAX_SLICE_MB=8
FETCH_PARAMS_slice1 := AXI_DATA_W=256 MAX_SLICE_MB=1
FETCH_PARAMS_axi128 := AXI_DATA_W=128 MAX_SLICE_MB=8
FETCH_PARAMS_lanes3 := AXI_DATA_W=256 MAX_SLICE_MB=8 NUM_LANES=3

# The proxy picture writer behind the fetch
PROXY_RTL := rtl/rsl_proxy_mean.v rtl/rsl_proxy_plane.v rtl/rsl_proxy_drain.v rtl/rsl_proxy.v
PROXY_CHECKERS := $(FETCH_CHECKERS) dv/checkers/rsl_proxy_chk.sv
PROXY_TB := dv/fetch/tb_fetch_pkg.sv dv/fetch/tb_fetch_mem.sv dv/fetch/tb_proxy.sv
PROXY_BUILDS ?= default axi128

.PHONY: test-fetch test-fetch-proxy

$(FETCH_DIR)/%/Vtb_fetch: $(LIB_FILES) $(MACRO_FILES) $(FETCH_RTL) $(FETCH_CHECKERS) $(FETCH_TB) \
		rtl/rsl_defs.vh rtl/rsl_lanes.vh
	@echo "build tb_fetch $* ($(FETCH_PARAMS_$*))"
	@mkdir -p $(FETCH_DIR)/$*
	$(VERILATOR) $(SIM_FLAGS) -Mdir $(FETCH_DIR)/$* --top-module tb_fetch \
		$(addprefix -G,$(FETCH_PARAMS_$*)) $(LIB_FILES) $(MACRO_FILES) $(FETCH_RTL) \
		$(FETCH_CHECKERS) $(FETCH_TB) > $(FETCH_DIR)/$*/build.log 2>&1 || \
		{ tail -40 $(FETCH_DIR)/$*/build.log; exit 1; }

$(FETCH_DIR)/proxy-%/Vtb_proxy: $(LIB_FILES) $(MACRO_FILES) $(FETCH_RTL) $(PROXY_RTL) \
		$(PROXY_CHECKERS) $(PROXY_TB)
	@echo "build tb_proxy $* ($(FETCH_PARAMS_$*))"
	@mkdir -p $(FETCH_DIR)/proxy-$*
	$(VERILATOR) $(SIM_FLAGS) -Mdir $(FETCH_DIR)/proxy-$* --top-module tb_proxy \
		-GAXI_DATA_W=$(if $(filter axi128,$*),128,256) $(LIB_FILES) $(MACRO_FILES) $(FETCH_RTL) \
		$(PROXY_RTL) $(PROXY_CHECKERS) $(PROXY_TB) > $(FETCH_DIR)/proxy-$*/build.log 2>&1 || \
		{ tail -40 $(FETCH_DIR)/proxy-$*/build.log; exit 1; }

test-fetch: $(foreach build,$(FETCH_BUILDS),$(FETCH_DIR)/$(build)/Vtb_fetch) test-fetch-proxy
	@status=0; \
	for build in $(FETCH_BUILDS); do \
	  echo "run tb_fetch $$build"; \
	  $(FETCH_DIR)/$$build/Vtb_fetch $(SIM_RUN_FLAGS) \
	    $(call coverage_file,$(FETCH_DIR)/$$build/coverage.dat) || status=1; \
	done; \
	exit $$status

test-fetch-proxy: $(foreach build,$(PROXY_BUILDS),$(FETCH_DIR)/proxy-$(build)/Vtb_proxy)
	@status=0; \
	for build in $(PROXY_BUILDS); do \
	  echo "run tb_proxy $$build"; \
	  $(FETCH_DIR)/proxy-$$build/Vtb_proxy $(SIM_RUN_FLAGS) \
	    $(call coverage_file,$(FETCH_DIR)/proxy-$$build/coverage.dat) | \
	    tee $(FETCH_DIR)/proxy-$$build/run.log || status=1; \
	  grep -q "^PASS tb_proxy" $(FETCH_DIR)/proxy-$$build/run.log || status=1; \
	done; \
	exit $$status

# Equivalence of the default build with the two-lane RTL before NUM_LANES, taken from git
# (not in CI, 10 to 20 minutes with two jobs)
FETCH_EQUIV_REV ?= 1069bbd
FETCH_EQUIV_DIR := $(FETCH_DIR)/equiv
FETCH_EQUIV_GOLD := rsl_fifo.v rsl_spram.v rsl_spram_tile.v rsl_fetch_walk.v rsl_fetch_ring.v \
	rsl_fetch_seq.v rsl_fetch_fmt.v rsl_fetch_alpha.v rsl_fetch_rd.v rsl_fetch.v rsl_defs.vh

.PHONY: equiv-fetch

equiv-fetch:
	@command -v eqy >/dev/null || { echo "equiv-fetch: FAIL, eqy is not on PATH"; exit 1; }
	@echo "equiv-fetch: rsl_fetch against revision $(FETCH_EQUIV_REV)"
	@rm -rf $(FETCH_EQUIV_DIR) && mkdir -p $(FETCH_EQUIV_DIR)/gold
	@for file in $(FETCH_EQUIV_GOLD); do \
	  git show $(FETCH_EQUIV_REV):rtl/$$file > $(FETCH_EQUIV_DIR)/gold/$$file || exit 1; \
	done
	@sed -e "s|{gold}|$(abspath $(FETCH_EQUIV_DIR))/gold|g" -e "s|{rtl}|$(CURDIR)/rtl|g" \
	  -e "s|{macros}|$(CURDIR)/rtl/macros|g" -e "s|{root}|$(CURDIR)|g" \
	  dv/fetch/rsl_fetch_equiv.eqy > $(FETCH_EQUIV_DIR)/rsl_fetch_equiv.eqy
	@echo "equiv-fetch: partitioning and proving, log in $(FETCH_EQUIV_DIR)/eqy.log"
	@cd $(FETCH_EQUIV_DIR) && eqy -f -j $(or $(JOBS),2) -d work rsl_fetch_equiv.eqy > eqy.log 2>&1 || true
	@grep -v "Warning: Wire" $(FETCH_EQUIV_DIR)/eqy.log | grep -E "Could not prove|DONE" | tail -n 20
	@grep -q "DONE (PASS" $(FETCH_EQUIV_DIR)/eqy.log || { echo "equiv-fetch: FAIL"; exit 1; }
	@echo "equiv-fetch: PASS, $$(grep -c 'Proved equivalence' $(FETCH_EQUIV_DIR)/eqy.log) partitions proved"
