# =============================================================================
# config.mk : ORFS synthesis configuration for dl_mimo
# =============================================================================

export DESIGN_NAME = dl_mimo
UNIT_LISTS         = rtl/mimo/mimo.f

include $(dir $(DESIGN_CONFIG))../common.mk

# Booth-encoded multipliers give a smaller product tree than the plain array
export SYNTH_ARGS += -booth
