# =============================================================================
# config.mk : ORFS synthesis configuration for dl_ted
# =============================================================================

export DESIGN_NAME = dl_ted
UNIT_LISTS         = rtl/ted/ted.f

include $(dir $(DESIGN_CONFIG))../common.mk
