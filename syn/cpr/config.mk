# =============================================================================
# config.mk : ORFS synthesis configuration for dl_cpr
# =============================================================================

export DESIGN_NAME = dl_cpr
UNIT_LISTS         = rtl/foe/foe.f rtl/cpr/cpr.f

include $(dir $(DESIGN_CONFIG))../common.mk

# Booth-encoded multipliers give a smaller product tree than the plain array
export SYNTH_ARGS += -booth
