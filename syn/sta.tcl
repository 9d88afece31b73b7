# =============================================================================
# sta.tcl : slow-corner setup timing of one synthesized unit
# =============================================================================

# -----------------------------------------------------------------------------
# Inputs from the environment
# -----------------------------------------------------------------------------
set design_name $::env(DESIGN_NAME)
set netlist     $::env(SYN_NETLIST)
set report_dir  $::env(SYN_REPORT_DIR)

foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $netlist
link_design $design_name
read_sdc $::env(SDC_FILE)

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
# No parasitics exist before placement, so these are gate delays with pin
# loads only.
set worst [sta::worst_slack -max]
set tns   [sta::total_negative_slack -max]

report_checks -path_delay max -group_path_count 1 -fields {slew cap fanout} \
  -digits 1 > $report_dir/sta_worst.rpt
report_checks -path_delay max -group_path_count 200 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -format end -digits 1 > $report_dir/sta_endpoints.rpt

set failing 0
foreach end_path [find_timing_paths -path_delay max -group_path_count 100000 \
                    -endpoint_path_count 1 -slack_max 0] {
  incr failing
}

set summary [open $report_dir/sta_summary.txt w]
puts $summary [format "worst_slack_ps %.1f" $worst]
puts $summary [format "tns_ps %.1f" $tns]
puts $summary "failing_endpoints $failing"
close $summary

# -----------------------------------------------------------------------------
# Named paths of the unit
# -----------------------------------------------------------------------------
# A unit may time chosen paths through the pins of its kept submodules in
# syn/<unit>/sta_paths.tcl, which writes sta_paths.rpt and sta_paths.txt.
set unit_paths [file join [file dirname [info script]] \
                  [string range $design_name 3 end] sta_paths.tcl]
if {[file exists $unit_paths]} {
  source $unit_paths
}
