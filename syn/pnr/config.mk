# =============================================================================
# config.mk : ORFS layout configuration of the reduced build
# =============================================================================

# -----------------------------------------------------------------------------
# Design selection
# -----------------------------------------------------------------------------
# UNIT=top lays out dl_top, any other value one unit under the same settings.
UNIT                 ?= top
PNR_ROOT             := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME      = dl_$(UNIT)
export DESIGN_NICKNAME  = dl_$(UNIT)
export FLOW_VARIANT     = reduced

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------
PNR_LIST_EXPAND = awk '/^-f/ {while ((getline line < $$2) > 0) print line; next} {print}'

include $(PNR_ROOT)/syn/macros.mk

PNR_FILES              = $(shell cd $(PNR_ROOT) && $(PNR_LIST_EXPAND) rtl/dl_rtl.f)
export VERILOG_FILES   = $(addprefix $(PNR_ROOT)/,$(filter-out $(SYN_MODELS),$(PNR_FILES)))
export VERILOG_DEFINES = -D DL_REDUCED
export VERILOG_DEFINES += -D DL_ICG_ASAP7
export SDC_FILE        = $(PNR_ROOT)/syn/pnr/constraints.sdc

# -----------------------------------------------------------------------------
# Platform, corners and front end
# -----------------------------------------------------------------------------
export PLATFORM            = asap7
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY     = fake.*
export ADDER_MAP_FILE      =

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc

# A unit keeps its interface ports at the top of its own run.
export SYNTH_SLANG_ARGS    = --allow-toplevel-iface-ports --unroll-limit 1000000

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
# The units carry up to a few thousand boundary pins, which set the die edge
# before the cell area does. With its 4,214 pins one track apart on M4 and
# M5, dl_csr did not get through the first iteration of detailed routing.
# The pins are therefore two tracks apart, the vertical ones on M5 and M7,
# and a unit that is limited by its pins gets the utilization of the table
# below (in percent), which gives the die the edge that this needs. At 14 %
# the clock tree of dl_csr grew so long that hold repair ran out of buffers.
PNR_UTILIZATION_csr    = 25

PNR_UTILIZATION       ?= $(or $(PNR_UTILIZATION_$(UNIT)),35)

export CORE_UTILIZATION    = $(PNR_UTILIZATION)
export IO_PLACER_H         = M4
export IO_PLACER_V         = M5 M7
export PLACE_PINS_ARGS     = -min_distance 2 -min_distance_in_tracks
export CORE_ASPECT_RATIO   = 1
export CORE_MARGIN         = 4
export PLACE_DENSITY       = 0.55
export MACRO_PLACE_HALO    = 2 2

# -----------------------------------------------------------------------------
# Clock tree
# -----------------------------------------------------------------------------
export PRE_CTS_TCL         = $(PNR_ROOT)/syn/pnr/cts_hold.tcl
