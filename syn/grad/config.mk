# =============================================================================
# config.mk : ORFS synthesis configuration for dl_grad
# =============================================================================

export DESIGN_NAME = dl_grad
UNIT_LISTS         = rtl/mimo/mimo.f rtl/grad/grad.f

include $(dir $(DESIGN_CONFIG))../common.mk

# Booth-encoded multipliers give a smaller product tree than the plain array
export SYNTH_ARGS += -booth
