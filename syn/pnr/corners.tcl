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

# -----------------------------------------------------------------------------
# Cells and routing
# -----------------------------------------------------------------------------
# Fill and tap cells are left out of the count.
set block    [ord::get_db_block]
set cells    0
set unrouted 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isFiller] && [$master getType] ne "CORE_WELLTAP"} {
    incr cells
  }
}
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "pnr_begin cells"
puts "cells $cells"
puts "nets_without_wires $unrouted"
puts "pnr_end cells"

# -----------------------------------------------------------------------------
# Electrical checks
# -----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  puts "pnr_begin electrical $corner"
  report_check_types -max_slew -max_capacitance -scene $corner -violators
  puts "max_slew_violations [sta::max_slew_violation_count]"
  puts "max_cap_violations [sta::max_capacitance_violation_count]"
  puts "pnr_end electrical $corner"
}

# -----------------------------------------------------------------------------
# Clock gates
# -----------------------------------------------------------------------------
# Each gate is listed with the loads on its output net, the flops reached
# through the clock buffers below it and the slew at its output, so the
# drive of the x1 cell into the widest bank can be read off.
proc gated_flops {net} {
  set flops 0
  foreach iterm [$net getITerms] {
    if {![$iterm isInputSignal]} {
      continue
    }
    set inst   [$iterm getInst]
    set master [[$inst getMaster] getName]
    if {[regexp {^(BUF|HB|INV|CKINV)} $master]} {
      foreach out [$inst getITerms] {
        if {[$out isOutputSignal] && [$out getNet] ne "NULL"} {
          incr flops [gated_flops [$out getNet]]
        }
      }
    } elseif {[[$iterm getMTerm] getName] eq "CLK"} {
      incr flops
    }
  }
  return $flops
}

puts "pnr_begin clock gates"
foreach inst [$block getInsts] {
  if {![string match ICG* [[$inst getMaster] getName]]} {
    continue
  }
  set gclk [$inst findITerm GCLK]
  set net  [$gclk getNet]
  if {$net eq "NULL"} {
    continue
  }
  set loads [expr {[llength [$net getITerms]] - 1}]
  puts "gate [$inst getName] loads $loads flops [gated_flops $net]"
  report_slews [get_pins [$inst getName]/GCLK]
}
puts "pnr_end clock gates"
