# =============================================================================
# common.mk : shared ORFS synthesis settings for every unit
# =============================================================================

# -----------------------------------------------------------------------------
# Build selection
# -----------------------------------------------------------------------------
# SYN_BUILD picks the package sizes: reduced (LANES=8), slice (LANES=16 with
# the full build's 24 taps) or full (LANES=64).
SYN_BUILD       ?= reduced
SYN_ROOT        := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export FLOW_VARIANT    = $(SYN_BUILD)
ifeq ($(SYN_BUILD),reduced)
export VERILOG_DEFINES = -D DL_REDUCED
else ifeq ($(SYN_BUILD),slice)
export VERILOG_DEFINES = -D DL_SLICE
else
export VERILOG_DEFINES =
endif

# The clock-gate wrapper places the library's integrated clock-gate cell in
# synthesis, and simulation and lint keep its latch model.
export VERILOG_DEFINES += -D DL_ICG_ASAP7

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------
# A unit config sets DESIGN_NAME and UNIT_LISTS, the file lists it needs
# after the common one.
SYN_LISTS       = rtl/dl_common.f $(UNIT_LISTS)
include $(SYN_ROOT)/syn/macros.mk

SYN_FILES            = $(shell cd $(SYN_ROOT) && cat $(SYN_LISTS))
export VERILOG_FILES = $(addprefix $(SYN_ROOT)/,$(filter-out $(SYN_MODELS),$(SYN_FILES)))
export SDC_FILE      = $(SYN_ROOT)/syn/constraints.sdc

# -----------------------------------------------------------------------------
# Platform and front end
# -----------------------------------------------------------------------------
export PLATFORM            = asap7
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO    = 2 2
export GDS_ALLOW_EMPTY     = fake.*
export ADDER_MAP_FILE      =

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc

# A unit is synthesized on its own, so its interface ports are left open at
# the top. The frame search loops unroll past the slang default limit.
export SYNTH_SLANG_ARGS    = --allow-toplevel-iface-ports --unroll-limit 1000000

# The RAM wrappers place macros for arrays over 4,096 bits. Other arrays up
# to 16 kbit are built from flops, and larger ones are cut to one row and
# listed in reports/.../synth_mocked_memories.txt. The limit is raised
# because a cut array still fails the check when one row is wider than the
# limit.
export SYNTH_MEMORY_MAX_BITS     = 16384
export SYNTH_MOCK_LARGE_MEMORIES = 1
