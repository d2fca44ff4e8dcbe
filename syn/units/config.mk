# Rossland-VENC unit synthesis setup

UNIT_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

include $(UNIT_DIR)/../config.mk

# Unit under synthesis and its parameters
UNIT ?= rsl_venc
UNIT_PARAMS ?=
UNIT_RTL_DIR ?= $(REPO_DIR)/rtl

export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export VERILOG_TOP_PARAMS = $(subst =, ,$(UNIT_PARAMS))

# Read every RTL file so that a unit needs no file list of its own
export VERILOG_FILES = $(sort $(wildcard $(UNIT_RTL_DIR)/*.v))
export VERILOG_INCLUDE_DIRS = $(UNIT_RTL_DIR)
export SDC_FILE = $(WORK_HOME)/constraint.sdc
