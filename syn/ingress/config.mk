# =============================================================================
# config.mk : ORFS synthesis configuration for dl_ingress
# =============================================================================

export DESIGN_NAME = dl_ingress
UNIT_LISTS         = rtl/ingress/ingress.f

include $(dir $(DESIGN_CONFIG))../common.mk

# Submodules kept whole in the reduced build for the area breakdown. The
# front end names each one after its instance path.
ifeq ($(SYN_BUILD),reduced)
export SYNTH_KEEP_MODULES = dl_ingress_dc$$dl_ingress.u_dc \
                            dl_ingress_sf$$dl_ingress.u_sf \
                            dl_ingress_iq$$dl_ingress.u_iq \
                            dl_ingress_skew$$dl_ingress.u_skew \
                            dl_ingress_agc$$dl_ingress.u_agc
endif
