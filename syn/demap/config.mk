# =============================================================================
# config.mk : ORFS synthesis configuration for dl_demap
# =============================================================================

export DESIGN_NAME = dl_demap
UNIT_LISTS         = rtl/demap/demap.f

include $(dir $(DESIGN_CONFIG))../common.mk

# Submodules kept whole in the reduced build for the area breakdown. The
# front end names each one after its instance path.
ifeq ($(SYN_BUILD),reduced)
export SYNTH_KEEP_MODULES = dl_demap_llr$$dl_demap.u_llr \
                            dl_demap_pack$$dl_demap.u_pack \
                            dl_demap_fifo$$dl_demap.u_fifo
endif
