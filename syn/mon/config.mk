# =============================================================================
# config.mk : ORFS synthesis configuration for dl_mon
# =============================================================================

export DESIGN_NAME = dl_mon
UNIT_LISTS         = rtl/mon/mon.f

include $(dir $(DESIGN_CONFIG))../common.mk
