# =============================================================================
# config.mk : ORFS synthesis configuration for dl_foe
# =============================================================================

export DESIGN_NAME = dl_foe
UNIT_LISTS         = rtl/foe/foe.f

include $(dir $(DESIGN_CONFIG))../common.mk

# Booth-encoded multipliers give a smaller product tree than the plain array
export SYNTH_ARGS += -booth

# Submodules kept whole in the reduced build for the area breakdown. The
# front end names each one after its instance path.
ifeq ($(SYN_BUILD),reduced)
export SYNTH_KEEP_MODULES = dl_foe_det$$dl_foe.u_det \
                            dl_foe_ksb$$dl_foe.u_ksb \
                            dl_foe_da$$dl_foe.u_da \
                            dl_sincos$$dl_foe.g_lane[0].u_sincos \
                            dl_sincos$$dl_foe.g_lane[1].u_sincos \
                            dl_sincos$$dl_foe.g_lane[2].u_sincos \
                            dl_sincos$$dl_foe.g_lane[3].u_sincos \
                            dl_derotate$$dl_foe.g_lane[0].g_pol[0].u_derotate \
                            dl_derotate$$dl_foe.g_lane[0].g_pol[1].u_derotate \
                            dl_derotate$$dl_foe.g_lane[1].g_pol[0].u_derotate \
                            dl_derotate$$dl_foe.g_lane[1].g_pol[1].u_derotate \
                            dl_derotate$$dl_foe.g_lane[2].g_pol[0].u_derotate \
                            dl_derotate$$dl_foe.g_lane[2].g_pol[1].u_derotate \
                            dl_derotate$$dl_foe.g_lane[3].g_pol[0].u_derotate \
                            dl_derotate$$dl_foe.g_lane[3].g_pol[1].u_derotate
endif
