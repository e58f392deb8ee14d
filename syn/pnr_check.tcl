source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set report [open $::env(REPORTS_DIR)/pnr_check.rpt w]
set block [ord::get_db_block]

# CELLS
set cells 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isFiller] && ![string match *WELLTAP* [$master getType]] &&
      ![string match *ENDCAP* [$master getType]]} {
    incr cells
  }
}
puts $report "cells $cells"

# ROUTING
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] > 1 && [$net getWire] == "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted_nets $unrouted"

set metrics [open $::env(LOG_DIR)/5_2_route.json]
if {[regexp {"detailedroute__route__drc_errors":\s*(\d+)} [read $metrics] -> drc]} {
  puts $report "drc_violations $drc"
}
close $metrics

# TIMING
foreach corner $::env(CORNERS) {
  puts $report "setup_slack_$corner [format %.1f [sta::worst_slack -max -scene $corner]]"
  puts $report "hold_slack_$corner [format %.1f [sta::worst_slack -min -scene $corner]]"
}
close $report

report_checks -path_delay max -scenes WC -digits 1 -format full > $::env(REPORTS_DIR)/pnr_setup_WC.rpt
report_checks -path_delay min -scenes BC -digits 1 -format full > $::env(REPORTS_DIR)/pnr_hold_BC.rpt
