# Rossland-VENC setup for the OpenROAD flow

SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR := $(patsubst %/,%,$(dir $(SYN_DIR)))

# Block to build, the whole design unless a unit or sub-module is named
UNIT ?= rsl_venc
UNIT_PARAMS ?=
UNIT_RTL_DIR ?= $(REPO_DIR)/rtl

export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export PLATFORM = asap7

# Block parameters, given as NAME=VALUE words
export VERILOG_TOP_PARAMS = $(subst =, ,$(UNIT_PARAMS))

export VERILOG_FILES = $(addprefix $(UNIT_RTL_DIR)/,$(notdir $(shell cat $(REPO_DIR)/rtl/rsl_venc.f)))
export VERILOG_INCLUDE_DIRS = $(UNIT_RTL_DIR)
export SDC_FILE ?= $(SYN_DIR)/constraint.sdc

# Front end and mapping
export SYNTH_HDL_FRONTEND = slang
# Keep the hierarchy so that repeated units are optimized once. Flat synthesis of the full
# design did not finish within 50 minutes, and resource sharing alone ran for over 20.
export SYNTH_HIERARCHICAL = 1
export SYNTH_ARGS = -noabc -noshare
export ADDER_MAP_FILE :=

# Corners, with the RAM macros timed at both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros behind rsl_spram
RAM_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram_256x128 fakeram_256x64 fakeram7_128x64 \
	fakeram7_256x32 fakeram7_256x34 fakeram7_2048x39 fakeram_512x8
export ADDITIONAL_LEFS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement, with the settings of a block that needs its own first
ifeq ($(UNIT),rsl_ent_word)
# Spread the word shifters, which left 2,082 router violations at 40% and 0.60 with no global-routing overflow
export CORE_UTILIZATION ?= 30
export PLACE_DENSITY ?= 0.45
endif
ifeq ($(UNIT),rsl_fetch)
# Face the ring macros' clock pins to the core, because at the die edge they put 800 ps of insertion delay on every register
ifeq ($(filter NUM_LANES=3,$(UNIT_PARAMS)),)
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/pnr/fetch_macros.tcl
else
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/pnr/fetch_macros_lanes3.tcl
endif
endif
ifeq ($(UNIT),rsl_proxy)
# Face the tile buffer macros' pin edges to the open core, because placed face to face their read data pins overflowed global routing
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/pnr/proxy_macros.tcl
endif
ifeq ($(UNIT),rsl_fetch_ring)
# Face each slot's two halves and turn their clock pins to the core, as in the whole unit
ifneq ($(filter RD_DATA_W=512,$(UNIT_PARAMS)),)
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/pnr/fetch_ring_macros_lanes3.tcl
# Leave room for the input buffers between the macros and the die edge, where detailed
# placement at the clock tree found no site for 26 of them at 40% and a 3 um margin
export CORE_UTILIZATION ?= 30
endif
endif
ifeq ($(UNIT),rsl_proxy_plane)
# Stand the two tile buffers apart, because the macro placer faces their pin edges across one channel
export MACRO_PLACEMENT_TCL = $(SYN_DIR)/pnr/proxy_plane_macros.tcl
endif
# Repair hold with a larger buffer budget where the inputs write RAM macros directly, and in
# the fetch sequencer, read tracker and alpha walker, the tokenizer, the proxy plane and
# the FIFO blocks, whose outputs need more hold buffers than a fifth of their instances
# (the last four at the wider margin below)
ifneq ($(filter rsl_sbuf_bank rsl_sbuf_bank3 rsl_alpha_buf rsl_fetch_seq rsl_fetch_rd \
	rsl_fetch_alpha rsl_tokenize rsl_proxy_plane rsl_fifo,$(UNIT)),)
export HOLD_BUFFER_PERCENT ?= 100
endif
# Leave room for those buffers in the three-lane bank, where detailed placement found no
# site for one of them at 40%
ifeq ($(UNIT),rsl_sbuf_bank3)
export CORE_UTILIZATION ?= 25
endif
ifneq ($(HOLD_BUFFER_PERCENT),)
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(SYN_DIR)/pnr/hold_cts.tcl
endif
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# Leave out the flow's own stage reports to shorten the runs. Sign-off times the final
# layout again in syn/pnr/signoff.tcl and needs none of them.
export SKIP_REPORT_METRICS ?= 1

# Repair hold with a wider margin in these blocks, because at 20 ps output ports of each
# were up to 4 ps short at BC after detailed routing
ifneq ($(filter rsl_pwr rsl_alpha_code rsl_ent_word rsl_fetch_alpha rsl_tokenize rsl_proxy_plane \
	rsl_fifo,$(UNIT)),)
export HOLD_SLACK_MARGIN ?= 40
endif

# Repair every setup and hold violation, with a small margin for the router's detours
export TNS_END_PERCENT ?= 100
export SETUP_SLACK_MARGIN ?= 20
export HOLD_SLACK_MARGIN ?= 20
