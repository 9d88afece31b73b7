# =============================================================================
# constraints.sdc : 360 MHz flat timing of dl_top before placement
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
# Block boundary
# -----------------------------------------------------------------------------
set non_clock_inputs [all_inputs -no_clocks]

set_input_delay  [expr {$clk_period * $clk_io_pct}] -clock $clk_name $non_clock_inputs
set_output_delay [expr {$clk_period * $clk_io_pct}] -clock $clk_name [all_outputs]

# -----------------------------------------------------------------------------
# Reset and step exceptions
# -----------------------------------------------------------------------------
# The same nets as in the unit constraints are cut, here at the unit pins,
# because the resets and step replicas have no buffer trees before placement.
set unbuffered_pins [get_pins -quiet {u_*/rst_n u_*/dp_rst_n u_*/*.step}]
set_false_path -from [get_ports rst_n]
if {[llength $unbuffered_pins] > 0} {
  set_false_path -through $unbuffered_pins
}
