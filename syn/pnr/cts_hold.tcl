# =============================================================================
# cts_hold.tcl : hold repair allowance after clock tree synthesis
# =============================================================================

# The inputs of a unit that load a gated bank see the gate's insertion delay
# against the minimum input delay, so hold repair can need more buffers than
# the flow's default of a fifth of the instance count.
set pnr_hold_buffer_percent 40

rename repair_timing_helper repair_timing_helper_flow
proc repair_timing_helper {args} {
  global pnr_hold_buffer_percent
  repair_timing_helper_flow -max_buffer_percent $pnr_hold_buffer_percent {*}$args
}
