# =============================================================================
# config.mk : ORFS synthesis configuration for the gradient adder tree
# =============================================================================

# The dl_grad gradient tree over the lane groups, with the sizes that
# dl_grad gives it. At full size the 32 positions form 8 groups of 4,
# GROUP_W is 21 bits and GRAD_W 24 bits.
export DESIGN_NICKNAME    = dl_grad_tree
export VERILOG_TOP_PARAMS = NUM 8 IN_W 21 OUT_W 24

export DESIGN_NAME = dl_mimo_tree
UNIT_LISTS         = rtl/mimo/mimo.f

include $(dir $(DESIGN_CONFIG))../common.mk
