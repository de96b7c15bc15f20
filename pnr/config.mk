# Layout of one unit of the block on IHP SG13G2, from the netlist that synthesis wrote for it.
# The make call gives PNR_TOP (the unit's module) and PNR_NETLIST.

PNR_DIR  := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
SRAM_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

export PLATFORM            = ihp-sg13g2
export DESIGN_NAME         = $(PNR_TOP)
export DESIGN_NICKNAME     = $(PNR_TOP)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE            = $(PNR_DIR)/mdr_unit.sdc

# CORNERS
export CORNERS = slow fast

# SRAM MACROS
# Only the macros that the unit's netlist instantiates are read.
PNR_MACROS := $(sort $(shell grep -ohE 'RM_IHPSG13_1P_[0-9]+x[0-9]+_c[0-9]_bm_bist' $(PNR_NETLIST)))

export ADDITIONAL_LEFS      = $(foreach m,$(PNR_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_GDS       = $(foreach m,$(PNR_MACROS),$(SRAM_DIR)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(PNR_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(PNR_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach m,$(PNR_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)

# FLOORPLAN
export CORE_UTILIZATION  = 45
export PLACE_DENSITY     = 0.60
export MACRO_PLACE_HALO  = 20 20
export PDN_TCL           = $(PNR_DIR)/pdn.tcl

# MACRO FLOORPLANS
# A unit with a script of its own (pnr/UNIT_macros.tcl) places its macros by it.
export MACRO_PLACEMENT_TCL = $(wildcard $(PNR_DIR)/$(PNR_TOP)_macros.tcl)

# Placed freely at 45 %, the tile buffer's macros left a quarter of its die short of vertical
# tracks in global routing. Placed in rows, they still left 1,789 tracks short at 30 %.
ifeq ($(PNR_TOP),mdr_tile_buf)
export CORE_UTILIZATION = 25
endif

# At 45 % global routing left the depth unit 5 gcell edges short of tracks, and detailed
# routing still had 20 to 40 violations after 57 iterations. With the late queue's held
# entry it still had 54 to 264 violations at 40 % after 30 minutes of detailed routing.
ifeq ($(PNR_TOP),mdr_depth)
export CORE_UTILIZATION = 35
endif

# At 45 % global routing of the triangle setup's netlist left 1,750 gcell edges short of tracks,
# with 1,182 nets to cross the band between its top macros and the die edge, and at 40 % it
# left 6,060 short, with 1,353 nets to cross that band. At 35 % detailed routing still had 80
# to 110 violations in one spot after an hour, and with the perspective scale at 30 % it had
# 92 to 580 after 28 minutes.
ifeq ($(PNR_TOP),mdr_tri_setup)
export CORE_UTILIZATION = 25
endif

# The setup router carries three primitive and three record buses (9,192 port bits) around
# 6,800 cells, so its die is set by the pins: at 45 % the pin placer finds 1,700 places.
ifeq ($(PNR_TOP),mdr_setup_route)
export CORE_UTILIZATION = 1
endif

# Fill cells alone, because the decap cells break rule M1.b of the kit's DRC deck
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2

# TIMING REPAIR
# The route step drops HOLD_SLACK_MARGIN, so the repair after routing reads this copy
export HOLD_SLACK_MARGIN = 0.2
export ROUTE_HOLD_MARGIN = $(HOLD_SLACK_MARGIN)

# REPORTS
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/corners.tcl

export NUM_CORES ?= 3
