# Layout and power

PNR_DIR := $(BUILD)/pnr
PNR_CORES ?= 3

# Blocks in the order they are laid out, smallest first, as NAME or NAME:PARAM=VALUE,...
# Units past about 40,000 cells are taken by their sub-modules.
PNR_BLOCKS ?= rsl_pwr rsl_csr

# Instance of each block in the top-level testbench
PNR_SCOPE_rsl_csr := dut.u_csr
PNR_SCOPE_rsl_fetch := dut.u_fetch
PNR_SCOPE_rsl_dct := dut.u_dct
PNR_SCOPE_rsl_sbuf := dut.u_sbuf
PNR_SCOPE_rsl_qsearch := dut.u_qsearch
PNR_SCOPE_rsl_quant := dut.u_quant
PNR_SCOPE_rsl_ent := dut.u_ent
PNR_SCOPE_rsl_pack := dut.u_pack
PNR_SCOPE_rsl_pwr := dut.u_pwr

# Clip for the activity: 128 x 32 4:2:2 at slice width 1 is 16 slices
PNR_CLIP ?= +test=clip +clip=testsrc2 +w=128 +h=32 +fmt=422 +rate=middle +sw=1 +seed=60
PNR_CLIP_SIZE := 128x32:testsrc2:422p10

# Traced testbench, dumping only the laid-out blocks
PNR_TB_VARIANT := vcd
PNR_TB_DIR := $(BUILD)/tb-$(PNR_TB_VARIANT)
PNR_TB_BIN := $(PNR_TB_DIR)/obj/Vtb_rsl_venc
PNR_TRACE_CONFIG := $(PNR_TB_DIR)/trace.vlt
PNR_VCD := $(PNR_TB_DIR)/clip.vcd
# Every unit but the two counter banks is traced. The banks hold most of the design's
# nets, and no layout takes a bank whole.
PNR_TRACE_SCOPES ?= dut.u_csr dut.u_fetch dut.u_dct dut.u_sbuf dut.u_qsearch dut.u_quant \
	dut.u_ent dut.u_pack dut.u_pwr

.PHONY: pnr pnr-layout pnr-vcd pnr-tb

# Lay out every block, then time and measure each one, and fail unless every figure is met
pnr: pnr-layout pnr-vcd
	syn/pnr/signoff.sh $(PNR_DIR) $(abspath $(PNR_VCD)) \
		$(foreach block,$(PNR_BLOCKS),$(block)@$(PNR_SCOPE_$(firstword $(subst :, ,$(block))))) || true
	python3 syn/pnr/report.py $(PNR_DIR) $(PNR_BLOCKS)

pnr-layout:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@for block in $(PNR_BLOCKS); do \
	  NUM_CORES=$(PNR_CORES) syn/pnr/layout.sh $(PNR_DIR) $$block || echo "pnr: $$block did not finish"; \
	done

# Write the trace configuration only when the scope list changes
pnr-tb:
	@mkdir -p $(PNR_TB_DIR)
	@{ echo '`verilator_config'; echo 'tracing_off -scope "tb_rsl_venc*"'; \
	  $(foreach scope,$(PNR_TRACE_SCOPES),echo 'tracing_on -scope "tb_rsl_venc.$(scope)*"';) } > $(PNR_TRACE_CONFIG).new
	@cmp -s $(PNR_TRACE_CONFIG).new $(PNR_TRACE_CONFIG) || mv $(PNR_TRACE_CONFIG).new $(PNR_TRACE_CONFIG)
	@rm -f $(PNR_TRACE_CONFIG).new
	$(MAKE) --no-print-directory tb-build TB_VARIANT=$(PNR_TB_VARIANT) \
		SIM_FLAGS="$(SIM_FLAGS) --trace" \
		TB_SV="$(TB_SV) dv/tb/tb_vcd.sv $(PNR_TRACE_CONFIG)"

pnr-vcd: pnr-tb
	tests/clips.sh $(TB_CLIPS) $(PNR_CLIP_SIZE)
	@echo "pnr: simulating $(PNR_CLIP) for activity"
	$(PNR_TB_BIN) $(SIM_RUN_FLAGS) +clipdir=$(TB_CLIPS) $(PNR_CLIP) +vcd=$(PNR_VCD).raw \
		> $(PNR_TB_DIR)/clip.log 2>&1 || { tail -n 20 $(PNR_TB_DIR)/clip.log; exit 1; }
	@grep -q '^PASS' $(PNR_TB_DIR)/clip.log || { tail -n 20 $(PNR_TB_DIR)/clip.log; echo "pnr: clip test failed"; exit 1; }
	python3 syn/pnr/vcd_time.py $(PNR_VCD).raw $(PNR_VCD)
	@rm -f $(PNR_VCD).raw
