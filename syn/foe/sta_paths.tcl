# =============================================================================
# sta_paths.tcl : header weighting stage of dl_foe_da at WC
# =============================================================================

# Stage 7 multiplies each header product by its weight in the same cycle as
# the known-symbol turn and the mask, and its registers are the endpoints
# named here. The names need u_da kept.
set stage_cells [get_cells -quiet {u_da/z_re_q* u_da/z_im_q*}]
if {[llength $stage_cells] == 0} {
  error "sta_paths: stage 7 registers of u_da not found, is u_da kept?"
}

report_checks -path_delay max -to $stage_cells -group_path_count 1 \
  -fields {slew cap fanout} -digits 1 > $report_dir/sta_paths.rpt
report_checks -path_delay max -to $stage_cells -group_path_count 20 \
  -endpoint_path_count 1 -unique_paths_to_endpoint -format end -digits 1 \
  >> $report_dir/sta_paths.rpt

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

set path [lindex [find_timing_paths -path_delay max -to $stage_cells \
                    -group_path_count 1] 0]
if {$path eq ""} {
  error "sta_paths: no path into the stage 7 registers"
}
set paths [open $report_dir/sta_paths.txt w]
puts $paths [format "da_weight_slack_ps %.1f levels %d endpoints %d start %s end %s" \
               [get_property $path slack] [path_levels $path] [llength $stage_cells] \
               [get_full_name [get_property $path startpoint]] \
               [get_full_name [get_property $path endpoint]]]
close $paths
