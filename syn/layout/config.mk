# Estragon-MIMO layout settings for OpenROAD-flow-scripts on ASAP7

# DESIGN_NAME, SYNTH_NETLIST_FILES, DIE_AREA and CORE_AREA are given on the make
# command line
LAYOUT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export SDC_FILE = $(LAYOUT_DIR)/../esm.sdc

# SRAM and register-file macros of the RAM wrappers
LAYOUT_MACROS = fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 \
	fakeram7_256x32 fakeram7_256x34 fakeregfile_128x64 fakeregfile_32x46 \
	fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach m,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow corner for optimization, slow and fast corners for the checks
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Placement. Pins take every track of M4 and M5, because the units have
# thousands of port bits and a die sized for them spreads the clock tree.
export PLACE_DENSITY ?= 0.60
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export MACRO_PLACE_HALO = 2 2

# Place the macros of the detector queue, the LDL^H unit and the register
# file in columns whose pin edges face each other across channels with rows
# of cells (see the script)
ifneq ($(filter esm_det_queue esm_ldl esm_regs,$(DESIGN_NAME)),)
export MACRO_PLACEMENT_TCL = $(LAYOUT_DIR)/macro_columns.tcl
endif

# Keep 4 um clear at the sides of the channel estimator's macros, where the
# pins lie. The rows stop at the same distance, so that no cell sits inside
# the wider halo.
ifeq ($(DESIGN_NAME),esm_chest)
export MACRO_PLACE_HALO = 4 2
export MACRO_ROWS_HALO_X = 4
export MACRO_ROWS_HALO_Y = 2
endif

# Move each placed macro so that its pins meet the router's vias at their
# outer edge (see the script)
export POST_MACRO_PLACE_TCL = $(LAYOUT_DIR)/macro_pins.tcl

# Margins of the timing repair
export SETUP_SLACK_MARGIN ?= 0
export HOLD_SLACK_MARGIN ?= 0

# Write the figures of both corners after the final report. The final stage
# keeps every variable, so that the check can read the macro halo.
export KEEP_VARS = 1
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/checks.tcl
