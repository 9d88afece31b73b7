# =============================================================================
# config.mk : ORFS synthesis configuration for dl_demap
# =============================================================================

export DESIGN_NAME = dl_demap
UNIT_LISTS         = rtl/demap/demap.f

include $(dir $(DESIGN_CONFIG))../common.mk
