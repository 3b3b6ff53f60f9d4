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

# Floorplan and placement
export CORE_UTILIZATION ?= 45
# The path tables and the USB3 adapters hold register file macros with
# their pins on M4 at one edge, where the detailed router leaves spacing
# violations and shorts under this grid (doc/known_issues.rst, "Layout").
# Neither 30% utilization with a 4 um halo nor the platform's grid for
# blocks with macros (which left the macros' supply pins unconnected) mended
# it, so they keep the settings of every other unit.
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON = 0.10

# Repair hold with some room, since extraction after routing moved a
# register's own feedback path 1 ps under hold at the fast corner
export HOLD_SLACK_MARGIN = 20

# Hooks
export POST_FLOORPLAN_TCL = $(PNR_DIR)/time_reset.tcl
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/signoff.tcl

export NUM_CORES ?= 4
