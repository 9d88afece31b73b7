# =============================================================================
# config.mk : ORFS synthesis configuration for the symbol derotation
# =============================================================================

export DESIGN_NAME = dl_derotate
UNIT_LISTS         = rtl/foe/foe.f

include $(dir $(DESIGN_CONFIG))../common.mk

export SYNTH_ARGS += -booth
