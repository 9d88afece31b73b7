# =============================================================================
# config.mk : ORFS synthesis configuration for the BPS minimum search
# =============================================================================

export DESIGN_NAME = dl_cpr_min
UNIT_LISTS         = rtl/foe/foe.f rtl/cpr/cpr.f

include $(dir $(DESIGN_CONFIG))../common.mk
