# Layout and power

PNR_DIR := $(BUILD)/pnr
PNR_CORES ?= 3

# Blocks in the order they are laid out, smallest first, as NAME or NAME:PARAM=VALUE,...
# Cells after synthesis:
#   rsl_sbuf_bank     1,510    rsl_sbuf_rd     19,458    rsl_fetch       36,828
#   rsl_code          2,898    rsl_csr         24,082    rsl_dct_lane    37,092
#   rsl_tokenize      6,058    rsl_ent_pack    28,588    rsl_chain       42,608
#   rsl_pwr           6,266    rsl_qsearch     32,098    rsl_qpre        46,983
#   rsl_sbuf_wr      11,646    rsl_qmul        34,885    rsl_pack        66,846
#   rsl_ent_word     17,628                              rsl_alpha       68,604
#   rsl_alpha_token   5,070    rsl_alpha_word   8,924    rsl_alpha_buf   14,496
#   rsl_alpha_chain   8,276    rsl_alpha_pack  11,118    rsl_alpha_code  15,947
# A block of up to 70,000 cells can be laid out whole. The larger units are taken by their
# sub-modules, and so is rsl_sbuf (about 66,000), whose parts were signed off before the
# limit was raised from 40,000: rsl_sbuf by rsl_sbuf_bank, rsl_sbuf_rd and rsl_sbuf_wr,
# rsl_dct by rsl_dct_lane, rsl_ent by rsl_tokenize, rsl_code, rsl_chain, rsl_ent_pack and
# rsl_ent_word, and rsl_quant and each counter of rsl_rcount (132,255) by rsl_qpre,
# rsl_qmul and the same shared modules. rsl_pack holds rsl_pack_wr (56,816), so the
# write master is laid out with it rather than on its own. rsl_alpha is taken by its
# sub-modules, because laid out whole its token logic crowded the input pins.
PNR_BLOCKS ?= rsl_sbuf_bank rsl_code rsl_alpha_token rsl_tokenize rsl_pwr rsl_alpha_chain \
	rsl_alpha_word rsl_sbuf_wr rsl_alpha_pack rsl_alpha_buf rsl_alpha_code rsl_ent_word \
	rsl_sbuf_rd rsl_csr rsl_ent_pack rsl_qsearch rsl_qmul rsl_proxy rsl_fetch rsl_dct_lane \
	rsl_chain rsl_qpre rsl_pack

# Instance of each block in the top-level testbench whose activity it takes. The counter's
# sub-modules take theirs from the same modules in rsl_ent and rsl_quant, because the
# counter banks are not traced.
PNR_SCOPE_rsl_csr := dut.u_csr
PNR_SCOPE_rsl_fetch := dut.u_fetch
PNR_SCOPE_rsl_dct := dut.u_dct
PNR_SCOPE_rsl_sbuf := dut.u_sbuf
PNR_SCOPE_rsl_qsearch := dut.u_qsearch
PNR_SCOPE_rsl_quant := dut.u_quant
PNR_SCOPE_rsl_ent := dut.u_ent
PNR_SCOPE_rsl_pack := dut.u_pack
PNR_SCOPE_rsl_pwr := dut.u_pwr
PNR_SCOPE_rsl_proxy := dut.u_proxy
PNR_SCOPE_rsl_alpha := dut.u_alpha
PNR_SCOPE_rsl_code := dut.u_ent.g_code[0].u_code
PNR_SCOPE_rsl_chain := dut.u_ent.u_chain
PNR_SCOPE_rsl_tokenize := dut.u_ent.u_tokenize
PNR_SCOPE_rsl_qmul := dut.u_quant.u_qmul
PNR_SCOPE_rsl_qpre := dut.u_quant.u_qpre
PNR_SCOPE_rsl_dct_lane := dut.u_dct.g_lane[0].u_lane
PNR_SCOPE_rsl_pack_wr := dut.u_pack.u_wr
PNR_SCOPE_rsl_sbuf_wr := dut.u_sbuf.g_two.u_wr
PNR_SCOPE_rsl_sbuf_rd := dut.u_sbuf.g_two.g_reader[0].u_rd
PNR_SCOPE_rsl_sbuf_bank := dut.u_sbuf.g_two.g_bank[0].u_bank
PNR_SCOPE_rsl_ent_pack := dut.u_ent.u_pack
PNR_SCOPE_rsl_ent_word := dut.u_ent.u_word
PNR_SCOPE_rsl_alpha_token := dut.u_alpha.u_token
PNR_SCOPE_rsl_alpha_chain := dut.u_alpha.u_chain
PNR_SCOPE_rsl_alpha_code := dut.u_alpha.u_code
PNR_SCOPE_rsl_alpha_pack := dut.u_alpha.u_pack
PNR_SCOPE_rsl_alpha_word := dut.u_alpha.u_word
PNR_SCOPE_rsl_alpha_buf := dut.u_alpha.u_buf

# Clip for the activity: 128 x 32 4:2:2 at slice width 1 is 16 slices
PNR_CLIP ?= +test=clip +clip=testsrc2 +w=128 +h=32 +fmt=422 +rate=middle +sw=1 +seed=60
PNR_CLIP_SIZE := 128x32:testsrc2:422p10
# The alpha blocks take their activity from the same clip with its luma as alpha
PNR_ALPHA_CLIP ?= $(PNR_CLIP) +alpha=luma

# Traced testbench, dumping only the laid-out blocks
PNR_TB_VARIANT := vcd
PNR_TB_DIR := $(BUILD)/tb-$(PNR_TB_VARIANT)
PNR_TB_BIN := $(PNR_TB_DIR)/obj/Vtb_rsl_venc
PNR_TRACE_CONFIG := $(PNR_TB_DIR)/trace.vlt
PNR_VCD := $(PNR_TB_DIR)/clip.vcd
PNR_ACTIVITY := $(PNR_TB_DIR)/clip_activity.txt
PNR_ALPHA_VCD := $(PNR_TB_DIR)/clip_alpha.vcd
PNR_ALPHA_ACTIVITY := $(PNR_TB_DIR)/clip_alpha_activity.txt
PNR_ALPHA_BLOCKS := $(filter rsl_alpha%,$(PNR_BLOCKS))
PNR_MAIN_BLOCKS := $(filter-out rsl_alpha%,$(PNR_BLOCKS))
# Every unit but the two counter banks is traced. The banks hold most of the design's
# nets, and no layout takes a bank whole.
PNR_TRACE_SCOPES ?= dut.u_csr dut.u_fetch dut.u_dct dut.u_sbuf dut.u_qsearch dut.u_quant \
	dut.u_ent dut.u_pack dut.u_pwr dut.u_alpha dut.u_proxy

.PHONY: pnr pnr-layout pnr-stage pnr-flops pnr-vcd pnr-tb

# Lay out every block, then time and measure each one, and fail unless every figure is met
pnr: pnr-layout pnr-vcd
	syn/pnr/signoff.sh $(PNR_DIR) $(abspath $(PNR_VCD)) $(abspath $(PNR_ACTIVITY)) \
		$(foreach block,$(PNR_MAIN_BLOCKS),$(block)@$(PNR_SCOPE_$(firstword $(subst :, ,$(block))))) || true
	$(if $(PNR_ALPHA_BLOCKS),syn/pnr/signoff.sh $(PNR_DIR) $(abspath $(PNR_ALPHA_VCD)) $(abspath $(PNR_ALPHA_ACTIVITY)) \
		$(foreach block,$(PNR_ALPHA_BLOCKS),$(block)@$(PNR_SCOPE_$(firstword $(subst :, ,$(block))))) || true)
	python3 syn/pnr/report.py $(PNR_DIR) $(PNR_BLOCKS)

pnr-layout:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@for block in $(PNR_BLOCKS); do \
	  NUM_CORES=$(PNR_CORES) syn/pnr/layout.sh $(PNR_DIR) $$block || echo "pnr: $$block did not finish"; \
	done

# Time the blocks of a layout that stopped before routing ended, at their last finished step
pnr-stage:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@status=0; for block in $(PNR_BLOCKS); do \
	  syn/pnr/stage.sh $(PNR_DIR) $$block || status=1; \
	done; exit $$status

# Count the flops that take clip activity in each block's synthesized netlist, without a
# layout, and fail a block with more untraced flops than syn/pnr/untraced_flops.txt allows
pnr-flops: pnr-vcd
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	syn/pnr/flops.sh $(PNR_DIR) $(abspath $(PNR_ACTIVITY)) \
		$(foreach block,$(PNR_MAIN_BLOCKS),$(block)@$(PNR_SCOPE_$(firstword $(subst :, ,$(block))))) || true
	$(if $(PNR_ALPHA_BLOCKS),syn/pnr/flops.sh $(PNR_DIR) $(abspath $(PNR_ALPHA_ACTIVITY)) \
		$(foreach block,$(PNR_ALPHA_BLOCKS),$(block)@$(PNR_SCOPE_$(firstword $(subst :, ,$(block))))) || true)
	python3 syn/pnr/report.py --flops $(PNR_DIR) $(PNR_BLOCKS)

# Write the trace configuration only when the scope list changes
pnr-tb:
	@mkdir -p $(PNR_TB_DIR)
	@{ echo '`verilator_config'; echo 'tracing_off -scope "tb_rsl_venc*"'; \
	  $(foreach scope,$(PNR_TRACE_SCOPES),echo 'tracing_on -scope "tb_rsl_venc.$(scope)*"';) } > $(PNR_TRACE_CONFIG).new
	@cmp -s $(PNR_TRACE_CONFIG).new $(PNR_TRACE_CONFIG) || mv $(PNR_TRACE_CONFIG).new $(PNR_TRACE_CONFIG)
	@rm -f $(PNR_TRACE_CONFIG).new
	$(MAKE) --no-print-directory $(PNR_TB_BIN)

# Build the traced testbench without coverage, because the clip runs once
$(PNR_TB_BIN): COVERAGE_FLAGS :=
$(PNR_TB_BIN): SIM_OPT := -O0
$(PNR_TB_BIN): $(TB_DEPS) $(TB_DPI_OBJ) $(TB_MODEL_LIB) dv/tb/tb_vcd.sv $(PNR_TRACE_CONFIG)
	@echo "pnr: building the traced top-level testbench, log in $(PNR_TB_DIR)/build.log"
	@rm -f $@
	$(VERILATOR) $(SIM_FLAGS) --trace -Idv/tb --top-module tb_rsl_venc \
		-f $(RTL_LIST) -f $(MACRO_LIST) $(CHECKER_FILES) $(TB_SV) dv/tb/tb_vcd.sv $(PNR_TRACE_CONFIG) \
		$(abspath $(TB_DPI_OBJ)) $(abspath $(TB_MODEL_LIB)) -LDFLAGS -lm \
		-Mdir $(PNR_TB_DIR)/obj -o Vtb_rsl_venc > $(PNR_TB_DIR)/build.log 2>&1 || \
		{ tail -n 40 $(PNR_TB_DIR)/build.log; exit 1; }

pnr-vcd: pnr-tb
	tests/clips.sh $(TB_CLIPS) $(PNR_CLIP_SIZE)
	@echo "pnr: simulating $(PNR_CLIP) for activity"
	$(PNR_TB_BIN) $(SIM_RUN_FLAGS) +clipdir=$(TB_CLIPS) $(PNR_CLIP) +vcd=$(PNR_VCD).raw \
		> $(PNR_TB_DIR)/clip.log 2>&1 || { tail -n 20 $(PNR_TB_DIR)/clip.log; exit 1; }
	@grep -q '^PASS' $(PNR_TB_DIR)/clip.log || { tail -n 20 $(PNR_TB_DIR)/clip.log; echo "pnr: clip test failed"; exit 1; }
	python3 syn/pnr/vcd_time.py $(PNR_VCD).raw $(PNR_VCD)
	@rm -f $(PNR_VCD).raw
	python3 syn/pnr/vcd_activity.py $(PNR_VCD) tb_rsl_venc.dut $(PNR_ACTIVITY)
	@echo "pnr: simulating $(PNR_ALPHA_CLIP) for the alpha blocks' activity"
	$(PNR_TB_BIN) $(SIM_RUN_FLAGS) +clipdir=$(TB_CLIPS) $(PNR_ALPHA_CLIP) +vcd=$(PNR_ALPHA_VCD).raw \
		> $(PNR_TB_DIR)/clip_alpha.log 2>&1 || { tail -n 20 $(PNR_TB_DIR)/clip_alpha.log; exit 1; }
	@grep -q '^PASS' $(PNR_TB_DIR)/clip_alpha.log || { tail -n 20 $(PNR_TB_DIR)/clip_alpha.log; echo "pnr: alpha clip test failed"; exit 1; }
	python3 syn/pnr/vcd_time.py $(PNR_ALPHA_VCD).raw $(PNR_ALPHA_VCD)
	@rm -f $(PNR_ALPHA_VCD).raw
	python3 syn/pnr/vcd_activity.py $(PNR_ALPHA_VCD) tb_rsl_venc.dut $(PNR_ALPHA_ACTIVITY)
