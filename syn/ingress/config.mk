# =============================================================================
# config.mk : ORFS synthesis configuration for dl_ingress
# =============================================================================

export DESIGN_NAME = dl_ingress
UNIT_LISTS         = rtl/ingress/ingress.f

include $(dir $(DESIGN_CONFIG))../common.mk
