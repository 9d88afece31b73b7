# =============================================================================
# constraints.sdc : 360 MHz layout constraints of the reduced build
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
set clk_name      core_clock
set clk_port_name clk
set clk_period    2777

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]
set_clock_uncertainty -setup 50 [get_clocks $clk_name]
set_clock_uncertainty -hold  10 [get_clocks $clk_name]

# -----------------------------------------------------------------------------
# Boundary budgets
# -----------------------------------------------------------------------------
# Every port of dl_top and of a unit is driven by, or drives, a flop on the
# other side that shares this clock tree. The other side keeps a fifth of the
# period for its logic, and its flop is clocked as late as the flops of this
# side. The port delays are therefore given against the clock pin of one flop
# on the ungated tree of this side, so that after CTS both the launch of an
# input and the capture of an output carry that pin's insertion delay at
# each corner. Before CTS the clock is ideal and the pin adds nothing. The
# minimum input delay is the clock-to-output of an x1 flop at BC (32 ps
# driving one pin), and the neighbour's hold time is taken as zero.
set in_max_pct    0.20
set in_min        30
set out_max_pct   0.20
set out_min       0

set non_clock_inputs [all_inputs -no_clocks]

set tree_pins [get_pins -quiet -of_objects [get_nets -quiet $clk_port_name] -filter is_register_clock]
if {[llength $tree_pins] == 0} {
  set tree_pins [all_registers -clock_pins]
}
set launch_pin [lindex $tree_pins 0]

set_input_delay  -max [expr {$clk_period * $in_max_pct}]  -clock $clk_name -reference_pin $launch_pin $non_clock_inputs
set_input_delay  -min $in_min                              -clock $clk_name -reference_pin $launch_pin $non_clock_inputs
set_output_delay -max [expr {$clk_period * $out_max_pct}] -clock $clk_name -reference_pin $launch_pin [all_outputs]
set_output_delay -min $out_min                             -clock $clk_name -reference_pin $launch_pin [all_outputs]

# -----------------------------------------------------------------------------
# Port electrical
# -----------------------------------------------------------------------------
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $non_clock_inputs
set_load 2.0 [all_outputs]
