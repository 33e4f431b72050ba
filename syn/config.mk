# Synthesis configuration for the OpenROAD flow scripts
#
# syn/synth_timing.py --flow orfs writes the file list and the hierarchy
# script named below, then runs the flow's synth target with this file as
# DESIGN_CONFIG.

NGB_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
NGB_ROOT := $(abspath $(NGB_SYN_DIR)/..)

# Select top and sources
export NGB_TOP ?= ngb_top_mem
export NGB_FILE_LIST ?= $(NGB_ROOT)/build/syn/$(NGB_TOP)/files.f

export DESIGN_NAME = $(NGB_TOP)
export DESIGN_NICKNAME = $(NGB_TOP)
export PLATFORM = ihp-sg13g2
export VERILOG_FILES := $(shell sed -e 's@//.*@@' -e '/^[[:space:]]*$$/d' $(NGB_FILE_LIST))
export SDC_FILE = $(NGB_SYN_DIR)/constraint.sdc

# Read SystemVerilog with slang and keep the adders out of the generic ABC pass
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Keep each unit as its own module so that cells and paths name their unit
export SYNTH_HIERARCHICAL = 0
export SYNTH_CANONICALIZE_TCL ?= $(NGB_ROOT)/build/syn/$(NGB_TOP)/keep_units.tcl

# Map to the slow corner, the corner that sets the clock target
export LIB_FILES = $(SLOW_LIB_FILES)

# Add the SRAM macros behind ngb_sram_sp
NGB_SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
NGB_SRAM_MACROS = \
  RM_IHPSG13_1P_1024x64_c2_bm_bist \
  RM_IHPSG13_1P_512x64_c2_bm_bist \
  RM_IHPSG13_1P_512x32_c2_bm_bist

export ADDITIONAL_LEFS = $(foreach macro,$(NGB_SRAM_MACROS),$(NGB_SRAM_DIR)/lef/$(macro).lef)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(NGB_SRAM_MACROS),$(NGB_SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach macro,$(NGB_SRAM_MACROS),$(NGB_SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(NGB_SRAM_MACROS),$(NGB_SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib)
export ADDITIONAL_GDS = $(foreach macro,$(NGB_SRAM_MACROS),$(NGB_SRAM_DIR)/gds/$(macro).gds)

# Set corners and hold margin for later stages
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2
