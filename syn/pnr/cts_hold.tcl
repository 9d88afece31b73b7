# =============================================================================
# cts_hold.tcl : hold repair allowance after clock tree synthesis
# =============================================================================

# The inputs of a unit that load a gated bank see the gate's insertion delay
# against the minimum input delay, so hold repair can need more buffers than
# the flow's default of a fifth of the instance count. The flow sources this
# file inside a procedure, so the allowance is written into the wrapper.
rename repair_timing_helper repair_timing_helper_flow
proc repair_timing_helper {args} {
  repair_timing_helper_flow -max_buffer_percent 40 {*}$args
}
