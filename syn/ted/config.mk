# =============================================================================
# config.mk : ORFS synthesis configuration for dl_ted
# =============================================================================

export DESIGN_NAME = dl_ted
UNIT_LISTS         = rtl/ted/ted.f

include $(dir $(DESIGN_CONFIG))../common.mk

# Submodules kept whole in the reduced build for the area breakdown. The
# front end names each one after its instance path.
ifeq ($(SYN_BUILD),reduced)
export SYNTH_KEEP_MODULES = dl_ted_detect$$dl_ted.u_detect \
                            dl_ted_loop$$dl_ted.u_loop \
                            dl_ted_nco$$dl_ted.u_nco
endif
