# =============================================================================
# config.mk : ORFS synthesis configuration for dl_mimo
# =============================================================================

export DESIGN_NAME = dl_mimo
UNIT_LISTS         = rtl/mimo/mimo.f

include $(dir $(DESIGN_CONFIG))../common.mk

# Booth-encoded multipliers give a smaller product tree than the plain array
export SYNTH_ARGS += -booth

# Submodules kept whole in the reduced build for the area breakdown. The
# front end names each one after its instance path.
ifeq ($(SYN_BUILD),reduced)
export SYNTH_KEEP_MODULES = dl_mimo_window$$dl_mimo.u_window \
                            dl_mimo_tree$$dl_mimo.g_out[0].g_sym[0].u_tree_k1 \
                            dl_mimo_tree$$dl_mimo.g_out[0].g_sym[0].u_tree_k2 \
                            dl_mimo_tree$$dl_mimo.g_out[0].g_sym[0].u_tree_k3 \
                            dl_mimo_tree$$dl_mimo.g_out[0].g_sym[1].u_tree_k1 \
                            dl_mimo_tree$$dl_mimo.g_out[0].g_sym[1].u_tree_k2 \
                            dl_mimo_tree$$dl_mimo.g_out[0].g_sym[1].u_tree_k3 \
                            dl_mimo_tree$$dl_mimo.g_out[0].g_sym[2].u_tree_k1 \
                            dl_mimo_tree$$dl_mimo.g_out[0].g_sym[2].u_tree_k2 \
                            dl_mimo_tree$$dl_mimo.g_out[0].g_sym[2].u_tree_k3 \
                            dl_mimo_tree$$dl_mimo.g_out[0].g_sym[3].u_tree_k1 \
                            dl_mimo_tree$$dl_mimo.g_out[0].g_sym[3].u_tree_k2 \
                            dl_mimo_tree$$dl_mimo.g_out[0].g_sym[3].u_tree_k3 \
                            dl_mimo_tree$$dl_mimo.g_out[1].g_sym[0].u_tree_k1 \
                            dl_mimo_tree$$dl_mimo.g_out[1].g_sym[0].u_tree_k2 \
                            dl_mimo_tree$$dl_mimo.g_out[1].g_sym[0].u_tree_k3 \
                            dl_mimo_tree$$dl_mimo.g_out[1].g_sym[1].u_tree_k1 \
                            dl_mimo_tree$$dl_mimo.g_out[1].g_sym[1].u_tree_k2 \
                            dl_mimo_tree$$dl_mimo.g_out[1].g_sym[1].u_tree_k3 \
                            dl_mimo_tree$$dl_mimo.g_out[1].g_sym[2].u_tree_k1 \
                            dl_mimo_tree$$dl_mimo.g_out[1].g_sym[2].u_tree_k2 \
                            dl_mimo_tree$$dl_mimo.g_out[1].g_sym[2].u_tree_k3 \
                            dl_mimo_tree$$dl_mimo.g_out[1].g_sym[3].u_tree_k1 \
                            dl_mimo_tree$$dl_mimo.g_out[1].g_sym[3].u_tree_k2 \
                            dl_mimo_tree$$dl_mimo.g_out[1].g_sym[3].u_tree_k3
endif
