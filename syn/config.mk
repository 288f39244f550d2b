# Layout of blw_top on IHP SG13G2 in the stock flow

SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
PDK_ROOT ?= /opt/pdk
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

export PLATFORM = ihp-sg13g2
export DESIGN_NAME = blw_top
export DESIGN_NICKNAME = blw
export SDC_FILE = $(SYN_DIR)blw.sdc

# SRAM macros
SRAM_MACROS = RM_IHPSG13_1P_2048x64_c2_bm_bist \
              RM_IHPSG13_2P_1024x32_c2_bm_bist \
              RM_IHPSG13_1P_256x32_c2_bm_bist
export ADDITIONAL_LEFS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(macro).lef)
export ADDITIONAL_GDS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(macro).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib)

# Corners
export CORNERS = slow fast
# Hold repair keeps 0.3 ns in hand. On the 3.5 mm die the detailed routes took up to
# 0.2 ns off the slack that repair left on the APB address inputs at the slow corner.
export HOLD_SLACK_MARGIN = 0.3

# Floorplan, about half full; the macros sit in a row along the top edge, pins facing down.
# The acoustic path took the cells from 4.2 to 6.1 mm2 (macros included), so the die
# grew from 2.8 to 3.5 mm on a side to keep the same fill.
export DIE_AREA = 0 0 3500 3500
export CORE_AREA = 30 30 3470 3470
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 40 40
export MACRO_PLACEMENT_TCL = $(SYN_DIR)macro_place.tcl
export PDN_TCL = $(SYN_DIR)pdn.tcl
