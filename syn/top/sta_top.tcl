# =============================================================================
# sta_top.tcl : flat slow-corner timing of the linked dl_top
# =============================================================================

# -----------------------------------------------------------------------------
# Inputs from the environment
# -----------------------------------------------------------------------------
set report_dir $::env(TOP_WORK)

foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
foreach netlist $::env(TOP_NETLISTS) {
  read_verilog $netlist
}
link_design dl_top
read_sdc $::env(SDC_FILE)

puts "unit_pins_cut [llength [get_pins -quiet {u_*/rst_n u_*/dp_rst_n u_*/*.step}]]"

# -----------------------------------------------------------------------------
# Whole block
# -----------------------------------------------------------------------------
set worst [sta::worst_slack -max]
set tns   [sta::total_negative_slack -max]

report_checks -path_delay max -group_path_count 1 -fields {slew cap fanout} \
  -digits 1 > $report_dir/sta_worst.rpt
report_checks -path_delay max -group_path_count 200 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -format end -digits 1 > $report_dir/sta_endpoints.rpt

set failing 0
foreach end_path [find_timing_paths -path_delay max -group_path_count 1000000 \
                    -endpoint_path_count 1 -slack_max 0] {
  incr failing
}

# -----------------------------------------------------------------------------
# Paths between units
# -----------------------------------------------------------------------------
# A path between units leaves one unit at an output pin and enters another
# at an input pin.
set unit_outputs {}
set unit_inputs  {}
foreach unit $::env(TOP_UNITS) {
  foreach pin [get_pins -quiet u_$unit/*] {
    set direction [get_property $pin direction]
    if {$direction == "output"} {
      lappend unit_outputs $pin
    } elseif {$direction == "input"} {
      lappend unit_inputs $pin
    }
  }
}
puts "unit_pins [llength $unit_outputs] out [llength $unit_inputs] in"

report_checks -path_delay max -through $unit_outputs -through $unit_inputs \
  -group_path_count 1 -fields {slew cap fanout} -digits 1 > $report_dir/sta_inter_unit.rpt
report_checks -path_delay max -through $unit_outputs -through $unit_inputs \
  -group_path_count 200 -endpoint_path_count 1 -unique_paths_to_endpoint -format end \
  -digits 1 > $report_dir/sta_inter_unit_endpoints.rpt
set inter_paths [find_timing_paths -path_delay max -through $unit_outputs \
                   -through $unit_inputs -group_path_count 1]
set inter_slack none
if {[llength $inter_paths] > 0} {
  set inter_slack [format "%.1f" [get_property [lindex $inter_paths 0] slack]]
}

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
set summary [open $report_dir/sta_summary.txt w]
puts $summary [format "worst_slack_ps %.1f" $worst]
puts $summary [format "tns_ps %.1f" $tns]
puts $summary "failing_endpoints $failing"
puts $summary "inter_unit_slack_ps $inter_slack"
close $summary
