# SLOW CORNER
read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
foreach lef $::env(ADDITIONAL_LEFS) {
  read_lef $lef
}
foreach lib $::env(WC_LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(RESULTS_DIR)/1_2_yosys.v
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)
set sta_recovery_removal_checks_enabled 0

# BUFFERING
# The netlist is not placed, so repair_design buffers for fanout, slew and capacitance with
# no wire load. The result shows how much of a failure is due to unbuffered fanout.
set report $::env(REPORTS_DIR)/synth_buffered.rpt
set unbuffered [sta::format_time [sta::worst_slack_cmd max] 1]
repair_design
set out [open $report w]
puts $out "worst slack unbuffered $unbuffered"
puts $out "worst slack buffered [sta::format_time [sta::worst_slack_cmd max] 1]"
close $out
report_checks -path_delay max -digits 1 -fields {fanout cap slew} >> $report
