# Layout of one Gilding-EVB unit on SG13G2 with OpenROAD-flow-scripts
#
# The caller names the unit and its netlist:
#   LAYOUT_UNIT     top module of the unit (gld_link_frontend, gld_frag_buffer, ...)
#   LAYOUT_NETLIST  its synthesized netlist

LAYOUT_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM = ihp-sg13g2
export DESIGN_NAME = $(LAYOUT_UNIT)
export DESIGN_NICKNAME = $(LAYOUT_UNIT)
export SYNTH_NETLIST_FILES = $(LAYOUT_NETLIST)
export SDC_FILE = $(LAYOUT_HOME)/gld_top.sdc

# Slow 1.08 V and fast 1.32 V corners
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2
export SETUP_SLACK_MARGIN = 0.05

# SRAM macros, only for the units that hold them
SRAM_VIEWS := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
UNIT_MACROS_gld_frag_buffer := RM_IHPSG13_1P_2048x64_c2_bm_bist RM_IHPSG13_1P_1024x32_c2_bm_bist \
  RM_IHPSG13_2P_512x16_c2_bm_bist \
  RM_IHPSG13_2P_256x32_c2_bm_bist RM_IHPSG13_2P_256x16_c2_bm_bist
UNIT_MACROS := $(UNIT_MACROS_$(LAYOUT_UNIT))

ifneq ($(UNIT_MACROS),)
export ADDITIONAL_LEFS = $(foreach m,$(UNIT_MACROS),$(SRAM_VIEWS)/lef/$(m).lef)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(UNIT_MACROS),$(SRAM_VIEWS)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(UNIT_MACROS),$(SRAM_VIEWS)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach m,$(UNIT_MACROS),$(SRAM_VIEWS)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_GDS = $(foreach m,$(UNIT_MACROS),$(SRAM_VIEWS)/gds/$(m).gds)
export PDN_TCL = $(LAYOUT_HOME)/pdn_macros.tcl
# Two 2048x64 macros of 784 x 627 um and eight smaller ones. With the second
# reader the cells took 105% of the rows that 2000 x 1700 um left them, and with
# the descriptor's five macros 86% of those of 2140 x 1740 um.
export DIE_AREA = 0 0 2460 2160
export CORE_AREA = 30 30 2430 2130
export MACRO_PLACE_HALO = 20 20
export PLACE_DENSITY = 0.55
else
# The parser is mostly copy flops, and at 45% their band rows are too full for
# detailed placement
CORE_UTILIZATION_gld_frag_parser := 35
# The top level's reset synchronizer and trigger register are copy flops and little else
CORE_UTILIZATION_gld_glue := 20
export CORE_UTILIZATION = $(or $(CORE_UTILIZATION_$(LAYOUT_UNIT)),45)
export PLACE_DENSITY = 0.60
endif

export NUM_CORES ?= 8

# Copies of a protected bit kept apart: empty sites beside every copy flop in
# each step that places cells, and rows of their own for copies 0, 1 and 2
export TMR_PAD_SITES ?= 2
export TMR_BAND_GAP_ROWS ?= 1
export TMR_BAND_PITCH_UM ?= 40
export TMR_BAND_DENSITY ?= 0.5
export POST_FLOORPLAN_TCL = $(LAYOUT_HOME)/tmr_bands.tcl
TMR_PADDING := $(LAYOUT_HOME)/tmr_padding.tcl
export PRE_GLOBAL_PLACE_TCL = $(TMR_PADDING)
export PRE_RESIZE_TCL = $(TMR_PADDING)
export PRE_DETAIL_PLACE_TCL = $(TMR_PADDING)
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(TMR_PADDING)
export PRE_CTS_TCL = $(TMR_PADDING)
export PRE_GLOBAL_ROUTE_TCL = $(TMR_PADDING)
