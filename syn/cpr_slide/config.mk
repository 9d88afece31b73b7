# =============================================================================
# config.mk : ORFS synthesis configuration for the BPS window sums
# =============================================================================

# The window sums span every symbol of a block, so this run times them at
# full size without the rotations before them.

export DESIGN_NAME = dl_cpr_slide
UNIT_LISTS         = rtl/foe/foe.f rtl/cpr/cpr.f

include $(dir $(DESIGN_CONFIG))../common.mk
