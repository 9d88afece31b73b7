# =============================================================================
# config.mk : ORFS synthesis configuration for dl_frame
# =============================================================================

export DESIGN_NAME = dl_frame
UNIT_LISTS         = rtl/frame/frame.f

include $(dir $(DESIGN_CONFIG))../common.mk
