# Larkspur-D2D layout settings for OpenROAD-flow-scripts

PROJECT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Design
# DESIGN_NAME picks the block: lk_adapter for the whole design, or one unit
# when the block is laid out unit by unit from the same file list.
export PLATFORM    = asap7
export DESIGN_NAME ?= lk_adapter
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

export VERILOG_FILES = $(addprefix $(PROJECT_DIR)/,$(filter %.v,$(shell cat $(PROJECT_DIR)/rtl/lk_adapter.f)))
export VERILOG_INCLUDE_DIRS = $(PROJECT_DIR)/rtl
export SDC_FILE = $(PROJECT_DIR)/syn/constraints.sdc

# Corners
export CORNER  = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Replay RAM macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
export MACRO_PLACE_HALO = 2 2

# The macros have no layout of their own
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.55

# Pins
# Units such as the CRC stages and the gearboxes have more port bits than
# one layer pair holds at every second track around their small core, so
# pins take every track on two layer pairs.
export IO_PLACER_H     = M4 M6
export IO_PLACER_V     = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Input launch, timing repair and reports
# The post-CTS hook counts min input delays from the clock tree and then
# repairs setup and hold itself, so the flow's repair at that step is off.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL          = $(PROJECT_DIR)/syn/hold_repair.tcl
export POST_FINAL_REPORT_TCL = $(PROJECT_DIR)/syn/corner_report.tcl
