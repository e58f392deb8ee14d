# SLOW CORNER
foreach lib $::env(WC_LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(RESULTS_DIR)/1_2_yosys.v
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

# Reset nets are not buffered before placement, so only data pins are timed here. The
# layout checks recovery and removal.
set sta_recovery_removal_checks_enabled 0

# REPORT
set report $::env(REPORTS_DIR)/synth_timing.rpt
report_tns -digits 1 > $report
report_worst_slack -max -digits 1 >> $report
report_checks -path_delay max -group_path_count 1 -fields {fanout cap slew} -digits 1 >> $report

# PORT PATHS
# The worst path through each pattern of SYN_THROUGH, for the budgets between units
set ports_report $::env(REPORTS_DIR)/synth_ports.rpt
report_tns -digits 1 > $ports_report
foreach pattern $::env(SYN_THROUGH) {
  report_checks -path_delay max -through [get_ports $pattern] -digits 1 >> $ports_report
}
