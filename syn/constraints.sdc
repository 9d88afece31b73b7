# =============================================================================
# constraints.sdc : 360 MHz unit constraints before placement
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
set clk_name      core_clock
set clk_port_name clk
set clk_period    2777
set clk_io_pct    0.2

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]

# -----------------------------------------------------------------------------
# Unit boundary
# -----------------------------------------------------------------------------
# Every unit input is driven by a flop of a neighbouring unit or of the top,
# and every output feeds one, so a fifth of the period is left for the other
# side of each boundary.
set non_clock_inputs [all_inputs -no_clocks]

set_input_delay  [expr {$clk_period * $clk_io_pct}] -clock $clk_name $non_clock_inputs
set_output_delay [expr {$clk_period * $clk_io_pct}] -clock $clk_name [all_outputs]

# -----------------------------------------------------------------------------
# Reset and step exceptions
# -----------------------------------------------------------------------------
# Resets and the replicated step reach every flop of a unit and get their
# buffer trees only in placement, so before placement they are cut and the
# data pins alone are timed. Both leave the top from a flop, and the step
# replicas are sized after placement against the full period.
set unbuffered_ports [get_ports -quiet {rst_n dp_rst_n *step}]
if {[llength $unbuffered_ports] > 0} {
  set_false_path -from $unbuffered_ports
}
