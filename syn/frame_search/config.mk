# =============================================================================
# config.mk : ORFS synthesis configuration for the frame search
# =============================================================================

export DESIGN_NAME = dl_frame_search
UNIT_LISTS         = rtl/frame/frame.f

include $(dir $(DESIGN_CONFIG))../common.mk
