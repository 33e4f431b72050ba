# Ningbo-GFB configuration for the OpenROAD flow scripts
#
# Use this file as DESIGN_CONFIG of $(FLOW_HOME)/Makefile. NGB_TOP names the
# flow top: a build (ngb_top_mem, ngb_top_stream) or one unit for layout.

NGB_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
NGB_ROOT := $(abspath $(NGB_SYN_DIR)/..)

export NGB_TOP ?= ngb_top_mem
NGB_BUILDS := ngb_top_mem ngb_top_stream

# Read a build's own file list, or the union of both lists for a unit
ifneq ($(filter $(NGB_TOP),$(NGB_BUILDS)),)
  NGB_FILE_LISTS := $(NGB_ROOT)/rtl/$(NGB_TOP).f
else
  NGB_FILE_LISTS := $(foreach build,$(NGB_BUILDS),$(NGB_ROOT)/rtl/$(build).f)
endif
NGB_RTL_FILES := $(shell awk '{ sub(/\/\/.*/, ""); gsub(/[[:space:]]/, "") } NF && !seen[$$0]++' $(NGB_FILE_LISTS))
ifeq ($(strip $(NGB_RTL_FILES)),)
  $(error no source files read from $(NGB_FILE_LISTS))
endif

# Swap RAM and clock gate wrappers for their synthesis views in syn/
NGB_VIEW = $(if $(wildcard $(NGB_SYN_DIR)/$(notdir $(1))),$(NGB_SYN_DIR)/$(notdir $(1)),$(NGB_ROOT)/$(1))

export DESIGN_NAME = $(NGB_TOP)
export DESIGN_NICKNAME = $(NGB_TOP)$(NGB_VARIANT)
export PLATFORM = ihp-sg13g2
export VERILOG_FILES := $(foreach file,$(NGB_RTL_FILES),$(call NGB_VIEW,$(file)))
export SDC_FILE = $(NGB_SYN_DIR)/constraint.sdc

# Set top parameters, such as a reduced size for layout
export VERILOG_TOP_PARAMS ?= $(NGB_TOP_PARAMS)

# Read SystemVerilog with slang and keep the adders out of the generic ABC pass
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Map without the Liberty wire loads, which buffer nearly every gate of a large unit
export SYNTH_SCRIPT = $(NGB_SYN_DIR)/synth.tcl

# Keep each unit of a build as its own module for the per-unit counts, and
# the units below a unit top when NGB_KEEP_UNITS is 1
ifneq ($(filter $(NGB_TOP),$(NGB_BUILDS)),)
  export SYNTH_CANONICALIZE_TCL = $(NGB_SYN_DIR)/keep_units.tcl
else ifeq ($(NGB_KEEP_UNITS),1)
  export SYNTH_CANONICALIZE_TCL = $(NGB_SYN_DIR)/keep_units.tcl
endif

# Add the SRAM macros behind ngb_sram_sp
NGB_SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
NGB_SRAM_MACROS = \
  RM_IHPSG13_1P_1024x64_c2_bm_bist \
  RM_IHPSG13_1P_512x32_c2_bm_bist

export ADDITIONAL_LEFS = $(foreach macro,$(NGB_SRAM_MACROS),$(NGB_SRAM_DIR)/lef/$(macro).lef)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(NGB_SRAM_MACROS),$(NGB_SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach macro,$(NGB_SRAM_MACROS),$(NGB_SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(NGB_SRAM_MACROS),$(NGB_SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib)
export ADDITIONAL_GDS = $(foreach macro,$(NGB_SRAM_MACROS),$(NGB_SRAM_DIR)/gds/$(macro).gds)

# Map and time at the slow corner, check hold at the fast corner too
export CORNERS = slow fast
export LIB_FILES = $(SLOW_LIB_FILES)
export HOLD_SLACK_MARGIN = 0.2

# Size the core from utilization, from NGB_CORE_SIDE in um, or from
# NGB_CORE_WIDTH and NGB_CORE_HEIGHT in um
NGB_CORE_WIDTH ?= $(NGB_CORE_SIDE)
NGB_CORE_HEIGHT ?= $(NGB_CORE_SIDE)
export CORE_MARGIN = 20
ifneq ($(NGB_CORE_WIDTH),)
  NGB_DIE_WIDTH := $(shell echo $$(( $(NGB_CORE_WIDTH) + 40 )))
  NGB_DIE_HEIGHT := $(shell echo $$(( $(NGB_CORE_HEIGHT) + 40 )))
  export DIE_AREA = 0 0 $(NGB_DIE_WIDTH) $(NGB_DIE_HEIGHT)
  export CORE_AREA = 20 20 $(shell echo $$(( $(NGB_CORE_WIDTH) + 20 ))) $(shell echo $$(( $(NGB_CORE_HEIGHT) + 20 )))
else
  export CORE_UTILIZATION ?= $(or $(NGB_CORE_UTILIZATION),40)
endif
export PLACE_DENSITY ?= $(or $(NGB_PLACE_DENSITY),0.60)

# Join the macro supply pins to the core grid
export PDN_TCL = $(NGB_SYN_DIR)/pdn.tcl
export MACRO_PLACE_HALO = 20 20

# Keep timing repair and fill as the flow sets them
export TNS_END_PERCENT = 100
export USE_FILL = 1

# Repair antennas after global route with a ratio margin
export POST_GLOBAL_ROUTE_TCL = $(NGB_SYN_DIR)/antenna.tcl

# Write slack per corner and unrouted nets after the final report
export POST_FINAL_REPORT_TCL = $(NGB_SYN_DIR)/corner_report.tcl
