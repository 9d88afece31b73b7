# =============================================================================
# config.mk : ORFS synthesis configuration for dl_err
# =============================================================================

export DESIGN_NAME = dl_err
UNIT_LISTS         = rtl/err/err.f

include $(dir $(DESIGN_CONFIG))../common.mk

# Submodules kept whole in the reduced build for the area breakdown. The
# front end names each one after its instance path.
ifeq ($(SYN_BUILD),reduced)
export SYNTH_KEEP_MODULES = dl_err_trig$$dl_err.g_trig_out[0].g_trig_sym[0].u_trig \
                            dl_err_trig$$dl_err.g_trig_out[0].g_trig_sym[1].u_trig \
                            dl_err_trig$$dl_err.g_trig_out[0].g_trig_sym[2].u_trig \
                            dl_err_trig$$dl_err.g_trig_out[0].g_trig_sym[3].u_trig \
                            dl_err_trig$$dl_err.g_trig_out[1].g_trig_sym[0].u_trig \
                            dl_err_trig$$dl_err.g_trig_out[1].g_trig_sym[1].u_trig \
                            dl_err_trig$$dl_err.g_trig_out[1].g_trig_sym[2].u_trig \
                            dl_err_trig$$dl_err.g_trig_out[1].g_trig_sym[3].u_trig
endif
