# =============================================================================
# config.mk : ORFS synthesis configuration for the cosine and sine table
# =============================================================================

export DESIGN_NAME = dl_sincos
UNIT_LISTS         = rtl/foe/foe.f

include $(dir $(DESIGN_CONFIG))../common.mk
