# =============================================================================
# config.mk : ORFS synthesis configuration for dl_grad
# =============================================================================

export DESIGN_NAME = dl_grad
UNIT_LISTS         = rtl/mimo/mimo.f rtl/grad/grad.f

include $(dir $(DESIGN_CONFIG))../common.mk

# Booth-encoded multipliers give a smaller product tree than the plain array
export SYNTH_ARGS += -booth

# Submodules kept whole in the reduced build for the area breakdown. The
# front end names each one after its instance path.
ifeq ($(SYN_BUILD),reduced)
export SYNTH_KEEP_MODULES = dl_mimo_window$$dl_grad.u_window \
                            dl_grad_sched$$dl_grad.u_sched \
                            dl_grad_cent$$dl_grad.u_cent \
                            dl_grad_sing$$dl_grad.u_sing
endif
