# =============================================================================
# config.mk : ORFS synthesis configuration for dl_interp
# =============================================================================

export DESIGN_NAME = dl_interp
UNIT_LISTS         = rtl/interp/interp.f

include $(dir $(DESIGN_CONFIG))../common.mk

# Booth-encoded multipliers give a smaller product tree than the plain array
export SYNTH_ARGS += -booth

# Submodules kept whole in the reduced build for the area breakdown. The
# front end names each one after its instance path.
ifeq ($(SYN_BUILD),reduced)
export SYNTH_KEEP_MODULES = dl_interp_farrow$$dl_interp.u_farrow \
                            dl_interp_gbx$$dl_interp.u_gbx \
                            dl_interp_pair$$dl_interp.u_gbx.u_pair \
                            dl_interp_req$$dl_interp.u_gbx.u_req
endif
