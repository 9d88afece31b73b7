# =============================================================================
# sta_top.tcl : flat slow-corner timing of a linked bottom-up design
# =============================================================================

# -----------------------------------------------------------------------------
# Inputs from the environment
# -----------------------------------------------------------------------------
set report_dir $::env(TOP_WORK)
set design     $::env(TOP_DESIGN)

foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
foreach netlist $::env(TOP_NETLISTS) {
  read_verilog $netlist
}
link_design $design
read_sdc $::env(SDC_FILE)

puts "instances [llength [get_cells -hierarchical *]]"

# -----------------------------------------------------------------------------
# Whole design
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
# Part pins
# -----------------------------------------------------------------------------
set part_outputs {}
set part_inputs  {}
set instances    {}
foreach cell [get_cells *] {
  if {[lsearch -exact $::env(TOP_PARTS) [get_property $cell ref_name]] < 0} {
    continue
  }
  set outputs {}
  set inputs  {}
  foreach pin [get_pins -of_objects $cell] {
    set direction [get_property $pin direction]
    if {$direction == "output"} {
      lappend outputs $pin
    } elseif {$direction == "input"} {
      lappend inputs $pin
    }
  }
  lappend instances [list [get_full_name $cell] $inputs $outputs]
  set part_outputs [concat $part_outputs $outputs]
  set part_inputs  [concat $part_inputs $inputs]
}
puts "part_pins [llength $instances] instances [llength $part_outputs] out [llength $part_inputs] in"

# -----------------------------------------------------------------------------
# Paths between parts
# -----------------------------------------------------------------------------
# A path between parts leaves one part at an output pin and enters a part at
# an input pin.
set between_slack none
if {[llength $part_outputs] > 0 && [llength $part_inputs] > 0} {
  report_checks -path_delay max -through $part_outputs -through $part_inputs \
    -group_path_count 1 -fields {slew cap fanout} -digits 1 > $report_dir/sta_between_parts.rpt
  report_checks -path_delay max -through $part_outputs -through $part_inputs \
    -group_path_count 200 -endpoint_path_count 1 -unique_paths_to_endpoint -format end \
    -digits 1 > $report_dir/sta_between_parts_endpoints.rpt
  set between_paths [find_timing_paths -path_delay max -through $part_outputs \
                       -through $part_inputs -group_path_count 1]
  if {[llength $between_paths] > 0} {
    set between_slack [format "%.1f" [get_property [lindex $between_paths 0] slack]]
  }
}

# -----------------------------------------------------------------------------
# Paths through one part
# -----------------------------------------------------------------------------
# A path that enters a part at an input pin and leaves it at an output pin
# without a flop in between is charged the budgets of both sides in the part
# runs, and is timed here in place.
set through [open $report_dir/sta_through.txt w]
set through_rpt $report_dir/sta_through.rpt
close [open $through_rpt w]
foreach instance $instances {
  lassign $instance name inputs outputs
  set slack none
  if {[llength $inputs] > 0 && [llength $outputs] > 0} {
    set paths [find_timing_paths -path_delay max -through $inputs -through $outputs \
                 -group_path_count 1]
    if {[llength $paths] > 0} {
      set slack [format "%.1f" [get_property [lindex $paths 0] slack]]
      report_checks -path_delay max -through $inputs -through $outputs \
        -group_path_count 1 -digits 1 >> $through_rpt
    }
  }
  puts $through "$name $slack"
}
close $through

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
set summary [open $report_dir/sta_summary.txt w]
puts $summary [format "worst_slack_ps %.1f" $worst]
puts $summary [format "tns_ps %.1f" $tns]
puts $summary "failing_endpoints $failing"
puts $summary "between_parts_slack_ps $between_slack"
close $summary
