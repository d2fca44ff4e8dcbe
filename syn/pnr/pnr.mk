# Layout and power

PNR_DIR := $(BUILD)/pnr
PNR_CORES ?= 3

# Blocks in the order they are laid out, smallest first, as NAME or NAME:PARAM=VALUE,...
# Cells after synthesis of this RTL:
#   rsl_sbuf_bank     1,510    rsl_alpha_pack   11,118    rsl_csr          30,326
#   rsl_code          2,898    rsl_sbuf_wr      11,646    rsl_qsearch      32,098
#   rsl_alpha_token   5,070    rsl_alpha_buf    14,496    rsl_qmul         34,885
#   rsl_fifo 288x4    5,982    rsl_alpha_code   15,947    rsl_dct_lane     37,092
#   rsl_tokenize      6,020    rsl_ent_word     17,628    rsl_fetch        39,590
#   rsl_pwr           6,536    rsl_sbuf_rd      19,458    rsl_chain        42,608
#   rsl_alpha_chain   8,276    rsl_fifo 256x16  21,381    rsl_proxy        44,255
#   rsl_alpha_word    8,924    rsl_ent_pack     28,734    rsl_qpre         44,776
# A block of up to 70,000 cells can be laid out whole. The larger units are taken by their
# sub-modules, and so is rsl_sbuf (about 66,000), whose parts were signed off before the
# limit was raised from 40,000: rsl_sbuf by rsl_sbuf_bank, rsl_sbuf_rd and rsl_sbuf_wr,
# rsl_dct by rsl_dct_lane, rsl_ent by rsl_tokenize, rsl_code, rsl_chain, rsl_ent_pack and
# rsl_ent_word, and rsl_quant and each counter of rsl_rcount (132,255) by rsl_qpre,
# rsl_qmul and the same shared modules. rsl_pack (about 114,000) is taken by the FIFOs of
# its write master rsl_pack_wr (103,465): the four beat FIFOs of 256 x 16 as one block and
# the W-channel FIFO of single writes (288 x 4) as another. rsl_alpha is taken by its
# sub-modules, because laid out whole its token logic crowded the input pins.
PNR_BLOCKS ?= rsl_sbuf_bank rsl_code rsl_alpha_token rsl_fifo:WIDTH=288,DEPTH=4 rsl_tokenize \
	rsl_pwr rsl_alpha_chain rsl_alpha_word rsl_alpha_pack rsl_sbuf_wr rsl_alpha_buf \
	rsl_alpha_code rsl_ent_word rsl_sbuf_rd rsl_fifo:WIDTH=256,DEPTH=16 rsl_ent_pack rsl_csr \
	rsl_qsearch rsl_qmul rsl_dct_lane rsl_fetch rsl_chain rsl_proxy rsl_qpre

# Blocks that are new or wider on the three-lane build, laid out with make pnr-lanes3,
# smallest first. Cells after synthesis:
#   rsl_fetch_seq       1,240    rsl_proxy_plane:CHROMA=1  7,536    rsl_sbuf_rd3     38,060
#   rsl_fetch_walk      2,795    rsl_fetch_alpha           7,903    rsl_ent_pack     45,174
#   rsl_proxy_mean      2,976    rsl_tokenize              9,132    rsl_qmul         51,777
#   rsl_sbuf_bank3      3,385    rsl_proxy_drain          10,445    rsl_sbuf_wr3     52,668
#   rsl_fetch_ring      3,542    rsl_fifo 648x4           13,382    rsl_qpre         66,871
#   rsl_fetch_rd        4,084    rsl_ent_word             25,372    rsl_chain        66,901
#   rsl_fetch_fmt       5,894    rsl_sbuf_rd3 ahead       37,365
#   rsl_proxy_plane     6,159
# rsl_code takes no lane count and is the same block on both builds. rsl_ent_pack takes
# the SIDE_W of rsl_ent. rsl_sbuf_rd3 is laid out as the coarse reader and again as a
# reader with its read-ahead FIFO, whose words are macros. rsl_fetch (57,962 cells, 24
# ring macros) and rsl_proxy (52,058) are taken by their sub-modules, because laid out
# whole on the two-lane build they peaked at 19.7 and 21.5 GB in detailed routing. One
# walker, one ring and one plane of each kind stand for the others. rsl_fifo 648x4 is
# the fetch's row queue. The proxy's sub-modules take no lane count, but the two-lane
# build lays out rsl_proxy whole, so they are listed here.
PNR_LANES3_BLOCKS ?= rsl_fetch_seq:RD_DATA_W=512,NUM_LANES=3 rsl_fetch_walk:RD_DATA_W=512 \
	rsl_proxy_mean rsl_sbuf_bank3 rsl_fetch_ring:RD_DATA_W=512 rsl_fetch_rd:RD_DATA_W=512 \
	rsl_fetch_fmt:RD_DATA_W=512,NUM_LANES=3 rsl_proxy_plane rsl_proxy_plane:CHROMA=1 \
	rsl_fetch_alpha:RD_DATA_W=512 rsl_tokenize:NUM_LANES=3 rsl_proxy_drain \
	rsl_fifo:WIDTH=648,DEPTH=4 rsl_ent_word:NUM_LANES=3 rsl_sbuf_rd3:AHEAD_ROWS=64 rsl_sbuf_rd3 \
	rsl_ent_pack:NUM_LANES=3,SIDE_W=20 rsl_qmul:NUM_LANES=3 rsl_sbuf_wr3 rsl_qpre:NUM_LANES=3 \
	rsl_chain:NUM_LANES=3

# Instance of each block in the top-level testbench whose activity it takes, by the whole
# entry with ':', ',' and '=' written as '_', or else by the module name. The counter's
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
PNR_SCOPE_rsl_fifo_WIDTH_256_DEPTH_16 := dut.u_pack.u_wr.g_bank[0].u_beats
PNR_SCOPE_rsl_fifo_WIDTH_288_DEPTH_4 := dut.u_pack.u_wr.u_wsingle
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
# Three-lane scopes that differ from the module's. rsl_quant weights with two-lane rsl_qpre
# units on every build, so the three-lane rsl_qpre takes the coarse counter bank's own.
PNR_SCOPE_rsl_sbuf_wr3 := dut.u_sbuf.g_three.u_wr
PNR_SCOPE_rsl_sbuf_rd3 := dut.u_sbuf.g_three.g_reader[0].u_rd
PNR_SCOPE_rsl_sbuf_rd3_AHEAD_ROWS_64 := dut.u_sbuf.g_three.g_reader[1].u_rd
PNR_SCOPE_rsl_sbuf_bank3 := dut.u_sbuf.g_three.g_bank[0].u_bank
PNR_SCOPE_rsl_qpre_NUM_LANES_3 := dut.u_coarse.u_qpre
# Sub-modules of the three-lane rsl_fetch and rsl_proxy. rsl_fetch_alpha takes the 4:4:4
# clip, which has no alpha plane, so it stays idle there as it does in the whole unit.
PNR_SCOPE_rsl_fetch_seq := dut.u_fetch.u_seq
PNR_SCOPE_rsl_fetch_walk := dut.u_fetch.u_walk_y
PNR_SCOPE_rsl_fetch_ring := dut.u_fetch.u_ring_y
PNR_SCOPE_rsl_fetch_rd := dut.u_fetch.u_rd
PNR_SCOPE_rsl_fetch_fmt := dut.u_fetch.u_fmt
PNR_SCOPE_rsl_fetch_alpha := dut.u_fetch.u_alpha
PNR_SCOPE_rsl_fifo_WIDTH_648_DEPTH_4 := dut.u_fetch.u_out
PNR_SCOPE_rsl_proxy_mean := dut.u_proxy.u_row_mean
PNR_SCOPE_rsl_proxy_plane := dut.u_proxy.u_plane_y
PNR_SCOPE_rsl_proxy_plane_CHROMA_1 := dut.u_proxy.u_plane_cb
PNR_SCOPE_rsl_proxy_drain := dut.u_proxy.u_drain

comma := ,
pnr_key = $(subst =,_,$(subst $(comma),_,$(subst :,_,$(1))))
pnr_scope = $(or $(PNR_SCOPE_$(call pnr_key,$(1))),$(PNR_SCOPE_$(firstword $(subst :, ,$(1)))),$(error pnr: no activity scope for $(1)))
pnr_items = $(foreach block,$(1),$(block)@$(call pnr_scope,$(block)))

# Clip for the activity: 128 x 32 4:2:2 at slice width 1 is 16 slices
PNR_CLIP ?= +test=clip +clip=testsrc2 +w=128 +h=32 +fmt=422 +rate=middle +sw=1 +seed=60
PNR_CLIP_SIZE := 128x32:testsrc2:422p10
# The alpha blocks take their activity from the same clip with its luma as alpha
PNR_ALPHA_CLIP ?= $(PNR_CLIP) +alpha=luma
# rsl_proxy takes its activity from the same clip coded with its proxy, because the
# clip alone leaves the proxy idle
PNR_PROXY_CLIP ?= $(patsubst +test=clip,+test=proxy_clip,$(PNR_CLIP))
# The three-lane blocks take theirs from the clip in 4:4:4, which loads all three lanes.
# The testbench puts every plane and stride of the three-lane build on 64 bytes.
PNR_LANES3_CLIP ?= $(patsubst +fmt=%,+fmt=444,$(PNR_CLIP))
PNR_LANES3_PROXY_CLIP ?= $(patsubst +test=clip,+test=proxy_clip,$(PNR_LANES3_CLIP))
PNR_LANES3_CLIP_SIZE := 128x32:testsrc2:444p12

# Traced testbenches, dumping only the laid-out blocks
PNR_TB_DIR := $(BUILD)/tb-vcd
PNR_TB_BIN := $(PNR_TB_DIR)/obj/Vtb_rsl_venc
PNR_VCD := $(PNR_TB_DIR)/clip.vcd
PNR_ACTIVITY := $(PNR_TB_DIR)/clip_activity.txt
PNR_ALPHA_VCD := $(PNR_TB_DIR)/clip_alpha.vcd
PNR_ALPHA_ACTIVITY := $(PNR_TB_DIR)/clip_alpha_activity.txt
PNR_PROXY_VCD := $(PNR_TB_DIR)/clip_proxy.vcd
PNR_PROXY_ACTIVITY := $(PNR_TB_DIR)/clip_proxy_activity.txt
PNR_LANES3_TB_DIR := $(BUILD)/tb-vcd-lanes3
PNR_LANES3_TB_BIN := $(PNR_LANES3_TB_DIR)/obj/Vtb_rsl_venc
PNR_LANES3_VCD := $(PNR_LANES3_TB_DIR)/clip.vcd
PNR_LANES3_ACTIVITY := $(PNR_LANES3_TB_DIR)/clip_activity.txt
PNR_LANES3_PROXY_VCD := $(PNR_LANES3_TB_DIR)/clip_proxy.vcd
PNR_LANES3_PROXY_ACTIVITY := $(PNR_LANES3_TB_DIR)/clip_proxy_activity.txt

# Blocks of each clip
PNR_LANES3_SET := $(filter $(PNR_LANES3_BLOCKS),$(PNR_BLOCKS))
PNR_TWO_LANE_SET := $(filter-out $(PNR_LANES3_SET),$(PNR_BLOCKS))
PNR_ALPHA_BLOCKS := $(filter rsl_alpha%,$(PNR_TWO_LANE_SET))
PNR_PROXY_BLOCKS := $(filter rsl_proxy%,$(PNR_TWO_LANE_SET))
PNR_MAIN_BLOCKS := $(filter-out rsl_alpha% rsl_proxy%,$(PNR_TWO_LANE_SET))
PNR_LANES3_PROXY_BLOCKS := $(filter rsl_proxy%,$(PNR_LANES3_SET))
PNR_LANES3_MAIN_BLOCKS := $(filter-out rsl_proxy%,$(PNR_LANES3_SET))
PNR_VCD_TARGETS := $(if $(PNR_TWO_LANE_SET),pnr-vcd) $(if $(PNR_LANES3_SET),pnr-vcd-lanes3)

# Every unit but the two counter banks is traced. The banks hold most of the design's
# nets, and no layout takes a bank whole. The three-lane testbench also traces the coarse
# bank's rsl_qpre.
PNR_TRACE_SCOPES ?= dut.u_csr dut.u_fetch dut.u_dct dut.u_sbuf dut.u_qsearch dut.u_quant \
	dut.u_ent dut.u_pack dut.u_pwr dut.u_alpha dut.u_proxy
PNR_LANES3_TRACE_SCOPES ?= $(PNR_TRACE_SCOPES) dut.u_coarse.u_qpre

# Sign-off and flop share of the blocks of one clip: VCD, activity, blocks
pnr_signoff = $(if $(3),syn/pnr/signoff.sh $(PNR_DIR) $(abspath $(1)) $(abspath $(2)) $(call pnr_items,$(3)) || true)
pnr_flops = $(if $(2),NUM_CORES=$(PNR_CORES) syn/pnr/flops.sh $(PNR_DIR) $(abspath $(1)) $(call pnr_items,$(2)) || true)

.PHONY: pnr pnr-lanes3 pnr-layout pnr-stage pnr-flops pnr-flops-lanes3 pnr-vcd pnr-vcd-lanes3 \
	pnr-tb pnr-tb-lanes3

# Lay out every block, then time and measure each one, and fail unless every figure is met
pnr: pnr-layout $(PNR_VCD_TARGETS)
	$(call pnr_signoff,$(PNR_VCD),$(PNR_ACTIVITY),$(PNR_MAIN_BLOCKS))
	$(call pnr_signoff,$(PNR_ALPHA_VCD),$(PNR_ALPHA_ACTIVITY),$(PNR_ALPHA_BLOCKS))
	$(call pnr_signoff,$(PNR_PROXY_VCD),$(PNR_PROXY_ACTIVITY),$(PNR_PROXY_BLOCKS))
	$(call pnr_signoff,$(PNR_LANES3_VCD),$(PNR_LANES3_ACTIVITY),$(PNR_LANES3_MAIN_BLOCKS))
	$(call pnr_signoff,$(PNR_LANES3_PROXY_VCD),$(PNR_LANES3_PROXY_ACTIVITY),$(PNR_LANES3_PROXY_BLOCKS))
	python3 syn/pnr/report.py $(PNR_DIR) $(PNR_BLOCKS)

# The same for the blocks of the three-lane build
pnr-lanes3:
	$(MAKE) --no-print-directory pnr PNR_BLOCKS="$(PNR_LANES3_BLOCKS)"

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
pnr-flops: $(PNR_VCD_TARGETS)
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	$(call pnr_flops,$(PNR_ACTIVITY),$(PNR_MAIN_BLOCKS))
	$(call pnr_flops,$(PNR_ALPHA_ACTIVITY),$(PNR_ALPHA_BLOCKS))
	$(call pnr_flops,$(PNR_PROXY_ACTIVITY),$(PNR_PROXY_BLOCKS))
	$(call pnr_flops,$(PNR_LANES3_ACTIVITY),$(PNR_LANES3_MAIN_BLOCKS))
	$(call pnr_flops,$(PNR_LANES3_PROXY_ACTIVITY),$(PNR_LANES3_PROXY_BLOCKS))
	python3 syn/pnr/report.py --flops $(PNR_DIR) $(PNR_BLOCKS)

pnr-flops-lanes3:
	$(MAKE) --no-print-directory pnr-flops PNR_BLOCKS="$(PNR_LANES3_BLOCKS)"

# Write a trace configuration only when its scope list changes: folder, scopes
define pnr_trace_config
	@mkdir -p $(1)
	@{ echo '`verilator_config'; echo 'tracing_off -scope "tb_rsl_venc*"'; \
	  $(foreach scope,$(2),echo 'tracing_on -scope "tb_rsl_venc.$(scope)*"';) } > $(1)/trace.vlt.new
	@cmp -s $(1)/trace.vlt.new $(1)/trace.vlt || mv $(1)/trace.vlt.new $(1)/trace.vlt
	@rm -f $(1)/trace.vlt.new
endef

pnr-tb:
	$(call pnr_trace_config,$(PNR_TB_DIR),$(PNR_TRACE_SCOPES))
	$(MAKE) --no-print-directory $(PNR_TB_BIN)

pnr-tb-lanes3:
	$(call pnr_trace_config,$(PNR_LANES3_TB_DIR),$(PNR_LANES3_TRACE_SCOPES))
	$(MAKE) --no-print-directory $(PNR_LANES3_TB_BIN)

# Build a traced testbench without coverage, because the clip runs once: folder, parameters
define PNR_TB_RULE
$(1)/obj/Vtb_rsl_venc: COVERAGE_FLAGS :=
$(1)/obj/Vtb_rsl_venc: SIM_OPT := -O0
$(1)/obj/Vtb_rsl_venc: $(TB_DEPS) $(TB_DPI_OBJ) $(TB_MODEL_LIB) dv/tb/tb_vcd.sv $(1)/trace.vlt
	@echo "pnr: building the traced top-level testbench$(if $(2), ($(2))), log in $(1)/build.log"
	@rm -f $$@
	$(VERILATOR) $$(SIM_FLAGS) -Werror-USERERROR --trace -Idv/tb --top-module tb_rsl_venc $(addprefix -G,$(2)) \
		-f $(RTL_LIST) -f $(MACRO_LIST) $(CHECKER_FILES) $(TB_SV) dv/tb/tb_vcd.sv $(1)/trace.vlt \
		$(abspath $(TB_DPI_OBJ)) $(abspath $(TB_MODEL_LIB)) -LDFLAGS -lm \
		-Mdir $(1)/obj -o Vtb_rsl_venc > $(1)/build.log 2>&1 || \
		{ tail -n 40 $(1)/build.log; exit 1; }
endef

$(eval $(call PNR_TB_RULE,$(PNR_TB_DIR),))
$(eval $(call PNR_TB_RULE,$(PNR_LANES3_TB_DIR),NUM_LANES=3))

# Simulate one clip and count its toggles: testbench, plusargs, VCD, activity, log
define pnr_clip_run
	@echo "pnr: simulating $(2) for activity"
	$(1) $(SIM_RUN_FLAGS) +clipdir=$(TB_CLIPS) $(2) +vcd=$(3).raw > $(5) 2>&1 || { tail -n 20 $(5); exit 1; }
	@grep -q '^PASS' $(5) || { tail -n 20 $(5); echo "pnr: clip test failed, see $(5)"; exit 1; }
	python3 syn/pnr/vcd_time.py $(3).raw $(3)
	@rm -f $(3).raw
	python3 syn/pnr/vcd_activity.py $(3) tb_rsl_venc.dut $(4)
endef

pnr-vcd: pnr-tb
	tests/clips.sh $(TB_CLIPS) $(PNR_CLIP_SIZE)
	$(call pnr_clip_run,$(PNR_TB_BIN),$(PNR_CLIP),$(PNR_VCD),$(PNR_ACTIVITY),$(PNR_TB_DIR)/clip.log)
	$(call pnr_clip_run,$(PNR_TB_BIN),$(PNR_ALPHA_CLIP),$(PNR_ALPHA_VCD),$(PNR_ALPHA_ACTIVITY),$(PNR_TB_DIR)/clip_alpha.log)
	$(call pnr_clip_run,$(PNR_TB_BIN),$(PNR_PROXY_CLIP),$(PNR_PROXY_VCD),$(PNR_PROXY_ACTIVITY),$(PNR_TB_DIR)/clip_proxy.log)

pnr-vcd-lanes3: pnr-tb-lanes3
	tests/clips.sh $(TB_CLIPS) $(PNR_LANES3_CLIP_SIZE)
	$(call pnr_clip_run,$(PNR_LANES3_TB_BIN),$(PNR_LANES3_CLIP),$(PNR_LANES3_VCD),$(PNR_LANES3_ACTIVITY),$(PNR_LANES3_TB_DIR)/clip.log)
	$(call pnr_clip_run,$(PNR_LANES3_TB_BIN),$(PNR_LANES3_PROXY_CLIP),$(PNR_LANES3_PROXY_VCD),$(PNR_LANES3_PROXY_ACTIVITY),$(PNR_LANES3_TB_DIR)/clip_proxy.log)
