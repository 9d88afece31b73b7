# =============================================================================
# config.mk : ORFS synthesis configuration for dl_csr
# =============================================================================

export DESIGN_NAME = dl_csr
UNIT_LISTS         = rtl/csr/csr.f

include $(dir $(DESIGN_CONFIG))../common.mk
