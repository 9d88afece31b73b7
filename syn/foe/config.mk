# =============================================================================
# config.mk : ORFS synthesis configuration for dl_foe
# =============================================================================

export DESIGN_NAME = dl_foe
UNIT_LISTS         = rtl/foe/foe.f

include $(dir $(DESIGN_CONFIG))../common.mk

# Booth-encoded multipliers give a smaller product tree than the plain array
export SYNTH_ARGS += -booth
