# =============================================================================
# config.mk : ORFS synthesis configuration for the dl_interp gearbox
# =============================================================================

# The gearbox and elastic buffer span all ITP_LANES interpolants, so this
# run times them at full size without the lanes around them.

export DESIGN_NAME = dl_interp_gbx
UNIT_LISTS         = rtl/interp/interp.f

include $(dir $(DESIGN_CONFIG))../common.mk
