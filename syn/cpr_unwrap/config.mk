# =============================================================================
# config.mk : ORFS synthesis configuration for the dl_cpr phase unwrap
# =============================================================================

# The unwrap carries its phase across every symbol of a block.

export DESIGN_NAME = dl_cpr_unwrap
UNIT_LISTS         = rtl/foe/foe.f rtl/cpr/cpr.f

include $(dir $(DESIGN_CONFIG))../common.mk
