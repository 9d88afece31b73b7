# =============================================================================
# config.mk : ORFS synthesis configuration for the demap packing
# =============================================================================

export DESIGN_NAME = dl_demap_pack
UNIT_LISTS         = rtl/demap/demap.f

include $(dir $(DESIGN_CONFIG))../common.mk
