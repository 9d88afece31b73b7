# =============================================================================
# config.mk : ORFS synthesis configuration for dl_interp
# =============================================================================

export DESIGN_NAME = dl_interp
UNIT_LISTS         = rtl/interp/interp.f

include $(dir $(DESIGN_CONFIG))../common.mk

# Booth-encoded multipliers give a smaller product tree than the plain array
export SYNTH_ARGS += -booth
