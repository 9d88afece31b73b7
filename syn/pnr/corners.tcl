# =============================================================================
# corners.tcl : slack, power and area of a layout per corner
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl

# -----------------------------------------------------------------------------
# Design and parasitics
# -----------------------------------------------------------------------------
set odb  $::env(PNR_ODB)
set sdc  [file rootname $odb].sdc
set spef $::env(RESULTS_DIR)/[file rootname $odb].spef
if {![file exists $::env(RESULTS_DIR)/$sdc]} {
  set sdc 1_synth.sdc
}
load_design $odb $sdc

# A layout that stopped before extraction is timed on placement estimates.
if {[file exists $spef]} {
  read_spef $spef
  puts "pnr_parasitics spef"
} else {
  estimate_parasitics -placement
  puts "pnr_parasitics placement"
}
set_propagated_clock [all_clocks]

# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    puts "pnr_begin $check $corner"
    report_checks -path_delay $delay -scenes $corner -format slack_only
    puts "pnr_end $check $corner"
  }
  puts "pnr_begin power $corner"
  report_power -scene $corner
  puts "pnr_end power $corner"
}

puts "pnr_begin area"
report_design_area
puts "pnr_end area"
