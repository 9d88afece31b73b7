# =============================================================================
# config.mk : ORFS synthesis configuration for dl_frame
# =============================================================================

export DESIGN_NAME = dl_frame
UNIT_LISTS         = rtl/frame/frame.f

include $(dir $(DESIGN_CONFIG))../common.mk

# Submodules kept whole in the reduced build for the area breakdown. The
# front end names each one after its instance path.
ifeq ($(SYN_BUILD),reduced)
export SYNTH_KEEP_MODULES = dl_frame_search$$dl_frame.u_search \
                            dl_frame_ctl$$dl_frame.u_ctl \
                            dl_frame_path$$dl_frame.u_path \
                            dl_frame_vote$$dl_frame.u_path.u_vote \
                            dl_frame_slip$$dl_frame.u_path.u_slip \
                            dl_frame_delay$$dl_frame.u_path.u_seg_delay \
                            dl_frame_delay$$dl_frame.u_path.u_pad_delay
endif
