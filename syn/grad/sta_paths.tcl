# =============================================================================
# sta_paths.tcl : singularity rebuild path of dl_grad at WC
# =============================================================================

# The rebuild path leaves the accumulators, passes the tap rounding and the
# mirror select in u_sing and re-enters the accumulators. The rebuild decision
# reaches the accumulator select through u_sing/due. Both need u_sing kept.
set mirror_pins [get_pins -quiet u_sing/y_mirror*]
set taps_pins   [get_pins -quiet u_sing/x_taps*]
set due_pins    [get_pins -quiet u_sing/due]
if {[llength $mirror_pins] == 0 || [llength $taps_pins] == 0
    || [llength $due_pins] == 0} {
  error "sta_paths: pins of u_sing not found, is u_sing kept?"
}

report_checks -path_delay max -through $mirror_pins -group_path_count 1 \
  -fields {slew cap fanout} -digits 1 > $report_dir/sta_paths.rpt
report_checks -path_delay max -through $taps_pins -through $mirror_pins \
  -group_path_count 1 -fields {slew cap fanout} -digits 1 >> $report_dir/sta_paths.rpt
report_checks -path_delay max -through $due_pins -group_path_count 1 \
  -fields {slew cap fanout} -digits 1 >> $report_dir/sta_paths.rpt

# Cell levels are the leaf output pins on the path after the launching flop
proc path_levels {path} {
  set levels 0
  foreach point [get_property $path points] {
    set pin [get_property $point pin]
    if {![get_property $pin is_hierarchical]
        && [get_property $pin direction] eq "output"} {
      incr levels
    }
  }
  return [expr {$levels - 1}]
}

set paths [open $report_dir/sta_paths.txt w]
# The loop is the part of the mirror path that starts at the accumulators
set through_sets [list sing_mirror [list -through $mirror_pins] \
                    sing_loop [list -through $taps_pins -through $mirror_pins] \
                    sing_due [list -through $due_pins]]
foreach {name through} $through_sets {
  set path [lindex [find_timing_paths -path_delay max {*}$through \
                      -group_path_count 1] 0]
  if {$path eq ""} {
    error "sta_paths: no path through $name"
  }
  puts $paths [format "%s_slack_ps %.1f levels %d start %s end %s" $name \
                 [get_property $path slack] [path_levels $path] \
                 [get_full_name [get_property $path startpoint]] \
                 [get_full_name [get_property $path endpoint]]]
}
close $paths
