# =============================================================================
# config.mk : ORFS synthesis configuration for the dl_cpr phase search
# =============================================================================

export DESIGN_NAME = dl_cpr_bps
UNIT_LISTS         = rtl/foe/foe.f rtl/cpr/cpr.f

include $(dir $(DESIGN_CONFIG))../common.mk

export SYNTH_ARGS += -booth

ifeq ($(SYN_BUILD),reduced)
export SYNTH_KEEP_MODULES = dl_cpr_slide$$dl_cpr_bps.u_slide \
                            dl_cpr_min$$dl_cpr_bps.u_min
endif
