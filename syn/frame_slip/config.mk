# =============================================================================
# config.mk : ORFS synthesis configuration for dl_frame_slip alone
# =============================================================================

# The slip decisions are the longest path of the full-size dl_frame, and
# this run times them without the rest of the unit.
export DESIGN_NAME = dl_frame_slip
UNIT_LISTS         = syn/frame_slip/slip.f

include $(dir $(DESIGN_CONFIG))../common.mk
