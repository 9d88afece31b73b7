# =============================================================================
# config.mk : ORFS synthesis configuration for dl_cpr
# =============================================================================

export DESIGN_NAME = dl_cpr
UNIT_LISTS         = rtl/foe/foe.f rtl/cpr/cpr.f

include $(dir $(DESIGN_CONFIG))../common.mk

# Booth-encoded multipliers give a smaller product tree than the plain array
export SYNTH_ARGS += -booth

# Submodules kept whole in the reduced build for the area breakdown. The
# front end names each one after its instance path.
ifeq ($(SYN_BUILD),reduced)
export SYNTH_KEEP_MODULES = dl_cpr_window$$dl_cpr.u_window \
                            dl_cpr_slide$$dl_cpr.u_window.u_slide \
                            dl_cpr_bps$$dl_cpr.u_bps \
                            dl_cpr_slide$$dl_cpr.u_bps.u_slide \
                            dl_cpr_min$$dl_cpr.u_bps.u_min \
                            dl_cpr_unwrap$$dl_cpr.u_unwrap \
                            dl_cordic_vec$$dl_cpr.g_angle_pol[0].g_angle_lane[0].u_cordic \
                            dl_cordic_vec$$dl_cpr.g_angle_pol[0].g_angle_lane[1].u_cordic \
                            dl_cordic_vec$$dl_cpr.g_angle_pol[0].g_angle_lane[2].u_cordic \
                            dl_cordic_vec$$dl_cpr.g_angle_pol[0].g_angle_lane[3].u_cordic \
                            dl_cordic_vec$$dl_cpr.g_angle_pol[1].g_angle_lane[0].u_cordic \
                            dl_cordic_vec$$dl_cpr.g_angle_pol[1].g_angle_lane[1].u_cordic \
                            dl_cordic_vec$$dl_cpr.g_angle_pol[1].g_angle_lane[2].u_cordic \
                            dl_cordic_vec$$dl_cpr.g_angle_pol[1].g_angle_lane[3].u_cordic \
                            dl_derotate$$dl_cpr.g_rot_pol[0].g_rot_lane[0].u_derotate \
                            dl_derotate$$dl_cpr.g_rot_pol[0].g_rot_lane[1].u_derotate \
                            dl_derotate$$dl_cpr.g_rot_pol[0].g_rot_lane[2].u_derotate \
                            dl_derotate$$dl_cpr.g_rot_pol[0].g_rot_lane[3].u_derotate \
                            dl_derotate$$dl_cpr.g_rot_pol[1].g_rot_lane[0].u_derotate \
                            dl_derotate$$dl_cpr.g_rot_pol[1].g_rot_lane[1].u_derotate \
                            dl_derotate$$dl_cpr.g_rot_pol[1].g_rot_lane[2].u_derotate \
                            dl_derotate$$dl_cpr.g_rot_pol[1].g_rot_lane[3].u_derotate \
                            dl_sincos$$dl_cpr.g_rot_pol[0].g_rot_lane[0].u_sincos \
                            dl_sincos$$dl_cpr.g_rot_pol[0].g_rot_lane[1].u_sincos \
                            dl_sincos$$dl_cpr.g_rot_pol[0].g_rot_lane[2].u_sincos \
                            dl_sincos$$dl_cpr.g_rot_pol[0].g_rot_lane[3].u_sincos \
                            dl_sincos$$dl_cpr.g_rot_pol[1].g_rot_lane[0].u_sincos \
                            dl_sincos$$dl_cpr.g_rot_pol[1].g_rot_lane[1].u_sincos \
                            dl_sincos$$dl_cpr.g_rot_pol[1].g_rot_lane[2].u_sincos \
                            dl_sincos$$dl_cpr.g_rot_pol[1].g_rot_lane[3].u_sincos
endif
