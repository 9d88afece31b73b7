# =============================================================================
# config.mk : ORFS synthesis configuration for dl_err
# =============================================================================

export DESIGN_NAME = dl_err
UNIT_LISTS         = rtl/err/err.f

include $(dir $(DESIGN_CONFIG))../common.mk
