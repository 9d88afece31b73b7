# =============================================================================
# config.mk : ORFS synthesis configuration for the vectoring CORDIC
# =============================================================================

# dl_cpr gives the CORDIC its 27-bit window sums.
export VERILOG_TOP_PARAMS = VEC_W 27

export DESIGN_NAME = dl_cordic_vec
UNIT_LISTS         = rtl/foe/foe.f

include $(dir $(DESIGN_CONFIG))../common.mk
