# Per-corner slack, routing and cell count of a finished layout

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set report [open $::env(REPORTS_DIR)/6_check.rpt w]

# Slack per corner
# The flow's own report gives the worst over both corners, so each corner is
# timed here once more from the same database and parasitics.
foreach corner $::env(CORNERS) {
  foreach {check limit} {setup max hold min} {
    set slack [worst_slack -corner $corner -$limit]
    set tns [total_negative_slack -corner $corner -$limit]
    puts $report [format "slack %s %s %.1f %.1f" $corner $check $slack $tns]
  }
}

# Routing and cells
set block [ord::get_db_block]
set unrouted 0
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
puts $report "unrouted $unrouted"

set dbu [$block getDbUnitsPerMicron]
set cells 0
set area 0.0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_WELLTAP CORE_SPACER ENDCAP ENDCAP_PRE}} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts $report "cells $cells"
puts $report "macros $macros"
puts $report [format "area %.1f" $area]
close $report
