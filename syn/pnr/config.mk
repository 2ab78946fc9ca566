# DESIGN
UNIT ?= rvt
PNR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
PNR_BUILD ?= $(PNR_ROOT)/build/pnr/$(UNIT)

export PLATFORM            = asap7
export DESIGN_NAME         = fg_$(UNIT)_wrap
export DESIGN_NICKNAME     = fg_$(UNIT)
export SYNTH_NETLIST_FILES = $(PNR_BUILD)/synth/netlist.v
export SDC_FILE            = $(PNR_ROOT)/syn/fg_doa.sdc

# REGISTER FILES
PNR_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS  = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
# The wrapper of the record writer has over 8,000 ports, which set its die.
# Its pins take every track, and its core is sized for their perimeter.
ifeq ($(UNIT),dma)
export CORE_UTILIZATION = 30
export PLACE_PINS_ARGS  = -min_distance 1 -min_distance_in_tracks
endif
# The wrappers of the ingest, ranking and steering units and of one Jacobi
# rotation unit have 4,300 to 9,100 ports, more than every second track of
# their dies holds. Their pins take every track.
ifneq ($(filter $(UNIT),ingest rank steer jacobi_rot16),)
export PLACE_PINS_ARGS  = -min_distance 1 -min_distance_in_tracks
endif
# The dwell sequencer's wrapper has 7,367 ports, almost every track of a die
# at 50%. Its core is sized at 40% to leave the pins some room.
ifeq ($(UNIT),dwell)
export CORE_UTILIZATION = 40
export PLACE_PINS_ARGS  = -min_distance 1 -min_distance_in_tracks
endif
export CORE_UTILIZATION ?= 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY_LB_ADDON ?= 0.20

# RESET
# The canonical constraints of the flow time the reset from the start. The
# floorplan hooks take it out of the floorplan's repair, because its net has
# no buffer tree before placement.
export FG_RESET_TIMED    = 1
export PRE_FLOORPLAN_TCL  = $(PNR_ROOT)/syn/pnr/reset_untimed.tcl
export POST_FLOORPLAN_TCL = $(PNR_ROOT)/syn/pnr/reset_timed.tcl

# CLOCK TREE
# Timing is repaired after global routing only, once the port budget follows
# the tree. The flow hides SDC_FILE from the stage, so the hook reads its
# own copy of the name.
export FG_CONSTRAINTS         = $(SDC_FILE)
export POST_CTS_TCL           = $(PNR_ROOT)/syn/pnr/port_reference.tcl
export SKIP_CTS_REPAIR_TIMING = 1

# REPORTS
export POST_FINAL_REPORT_TCL = $(PNR_ROOT)/syn/pnr/final_checks.tcl

# MACRO PLACEMENT
export POST_MACRO_PLACE_TCL = $(PNR_ROOT)/syn/pnr/macro_place.tcl
