# Timing of a synthesized or routed design at every corner

source $::env(SCRIPTS_DIR)/load.tcl

set stage [expr {[info exists ::env(LMG_STAGE)] ? $::env(LMG_STAGE) : "synth"}]
set design $::env(DESIGN_NAME)
set failed 0

# Load the netlist of the stage
if {$stage eq "synth"} {
  load_design 1_synth.odb 1_synth.sdc

  # Resets are buffered only at placement, so only data pins are timed here
  set_false_path -to [all_registers -async_pins]
} else {
  load_design 6_final.odb 6_final.sdc
  set_propagated_clock [all_clocks]
  read_spef $::env(RESULTS_DIR)/6_final.spef
}

set report $::env(REPORTS_DIR)/${stage}_timing.rpt
set out [open $report w]
puts $out "$design after $stage"
close $out

# Report each corner
foreach corner $::env(CORNERS) {
  set setup_ws [sta::worst_slack -scene $corner -max]
  set setup_tns [sta::total_negative_slack -scene $corner -max]
  set hold_ws [sta::worst_slack -scene $corner -min]
  set hold_tns [sta::total_negative_slack -scene $corner -min]
  puts [format "timing: %s %s %s setup WNS %.1f TNS %.1f hold WNS %.1f TNS %.1f ps" \
    $design $stage $corner $setup_ws $setup_tns $hold_ws $hold_tns]
  if {$setup_ws < 0 || $hold_ws < 0} {
    set failed 1
  }
  report_checks -scenes $corner -path_delay max -group_path_count 5 -format end >> $report
  report_checks -scenes $corner -path_delay max -fields {fanout cap slew} -digits 1 >> $report
  report_checks -scenes $corner -path_delay min -group_path_count 5 -format end >> $report
  report_checks -scenes $corner -path_delay min -fields {fanout cap slew} -digits 1 >> $report
}
report_design_area >> $report

# Routed designs must also be complete and free of router DRC violations
if {$stage ne "synth"} {
  package require json
  set metrics_file [open $::env(LOG_DIR)/5_2_route.json]
  set metrics [json::json2dict [read $metrics_file]]
  close $metrics_file
  set drc_errors [dict get $metrics detailedroute__route__drc_errors]
  puts "timing: $design router DRC violations $drc_errors"
  if {$drc_errors != 0} {
    set failed 1
  }
}

puts "timing: report in $report"
if {$stage ne "synth" && $failed} {
  puts "timing: $design FAILED"
  exit 1
}
