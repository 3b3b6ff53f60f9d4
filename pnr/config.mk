# Stock flow on ASAP7 for one build, or one unit of it, from a synthesized
# netlist. The caller sets DESIGN_NAME, SYNTH_NETLIST_FILES and WORK_HOME.
PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export SDC_FILE = $(PNR_DIR)/../syn/constraints.sdc
# A unit's outputs sorted for the SDC's boundary rule, which run.py writes
# beside its layout (pnr/ports.py); the SDC reads it again after placement
export UNIT_PORTS ?= $(wildcard $(WORK_HOME)/unit_ports.tcl)

# Corners
export CORNER = WC
export CORNERS = WC BC

# Macros that rtl/common's RAM wrappers map to
MACROS = fakeram7_256x256 fakeram7_64x256 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO ?= 2 2

# Register file macros have every signal pin on M4 along one edge. They are
# placed by hand, in columns at the core's sides, pins on the tracks and a
# channel of MACRO_PIN_CHANNEL um in front of them (macro_place.tcl). The
# macro placer sets any other macros of the unit between the columns.
export MACRO_PLACEMENT_TCL = $(PNR_DIR)/macro_place.tcl
export MACRO_PIN_EDGE_MASTERS ?= fakeregfile_*
export MACRO_PIN_CHANNEL ?= 6

# Floorplan and placement
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON = 0.10

# Repair hold with some room, since extraction after routing moved a
# register's own feedback path 1 ps under hold at the fast corner
export HOLD_SLACK_MARGIN = 20

# Hold buffers may reach this share of the unit's cells, in percent, in a
# second hold repair after the clock tree (hold_repair.tcl). The flow's own
# repair allows 20
export HOLD_BUFFER_PERCENT ?= 100

# Hooks
export POST_FLOORPLAN_TCL = $(PNR_DIR)/time_reset.tcl
export POST_CTS_TCL = $(PNR_DIR)/hold_repair.tcl
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/signoff.tcl

export NUM_CORES ?= 4
