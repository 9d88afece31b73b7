# =============================================================================
# config.mk : ORFS layout configuration of the reduced build
# =============================================================================

# -----------------------------------------------------------------------------
# Design selection
# -----------------------------------------------------------------------------
# UNIT names the unit laid out, from its make synth netlist.
UNIT                 ?= csr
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

# The layout starts from the unit netlist of make synth (PNR_NETLIST, set by
# syn/pnr.mk), so the flow's own synthesis step only copies it. The sources
# above are then read for nothing but the flow's dependency checks.
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)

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
# The units carry up to a few thousand boundary pins, which can set the die
# edge before the cell area does. The pins are two tracks apart, the
# horizontal ones on M4 and the vertical ones on M5 and M7.
#
# A unit that is limited by its pins gets its own rows in the tables below:
# utilization (percent), core margin (microns) and placement density. The
# core of dl_csr stays at 25 % because at 14 % its clock tree grew so long
# that hold repair ran out of buffers. Its die is widened by a margin without
# rows instead, so its 4,214 pins fill about 55 % of the pin slots of a 136
# micron die, and their nets can fan out before they reach the rows. The
# flops behind the pins line the core edge, so the cells are spread to a
# density of 0.45 to leave routing room between them. dl_mon, with 1,790
# pins, is limited by its cells and takes the defaults.
PNR_UTILIZATION_csr    = 25
PNR_MARGIN_csr         = 12
PNR_DENSITY_csr        = 0.45

PNR_UTILIZATION       ?= $(or $(PNR_UTILIZATION_$(UNIT)),35)
PNR_MARGIN            ?= $(or $(PNR_MARGIN_$(UNIT)),4)
PNR_DENSITY           ?= $(or $(PNR_DENSITY_$(UNIT)),0.55)

export CORE_UTILIZATION    = $(PNR_UTILIZATION)
export CORE_ASPECT_RATIO   = 1
export CORE_MARGIN         = $(PNR_MARGIN)
export PLACE_DENSITY       = $(PNR_DENSITY)
export IO_PLACER_H         = M4
export IO_PLACER_V         = M5 M7
export PLACE_PINS_ARGS     = -min_distance 2 -min_distance_in_tracks
export MACRO_PLACE_HALO    = 2 2

# -----------------------------------------------------------------------------
# Clock tree
# -----------------------------------------------------------------------------
export PRE_CTS_TCL         = $(PNR_ROOT)/syn/pnr/cts_hold.tcl
