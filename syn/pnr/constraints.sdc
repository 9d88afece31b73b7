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
# period for its logic. The minimum input delay is that flop's clock-to-output
# at the fast corner plus the insertion delay that this side's tree adds
# after CTS, so the inputs need no hold buffers. The neighbour's hold time is
# taken as zero.
set in_max_pct    0.20
set in_min        140
set out_max_pct   0.20
set out_min       0

set non_clock_inputs [all_inputs -no_clocks]

set_input_delay  -max [expr {$clk_period * $in_max_pct}]  -clock $clk_name $non_clock_inputs
set_input_delay  -min $in_min                              -clock $clk_name $non_clock_inputs
set_output_delay -max [expr {$clk_period * $out_max_pct}] -clock $clk_name [all_outputs]
set_output_delay -min $out_min                             -clock $clk_name [all_outputs]

# -----------------------------------------------------------------------------
# Port electrical
# -----------------------------------------------------------------------------
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $non_clock_inputs
set_load 2.0 [all_outputs]
