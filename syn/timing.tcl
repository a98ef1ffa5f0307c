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
  set line [format "timing: %s %s %s setup WNS %.1f TNS %.1f hold WNS %.1f TNS %.1f ps" \
    $design $stage $corner $setup_ws $setup_tns $hold_ws $hold_tns]
  puts $line
  set out [open $report a]
  puts $out $line
  close $out
  if {$setup_ws < 0 || $hold_ws < 0} {
    set failed 1
  }
  report_checks -scenes $corner -path_delay max -group_path_count 5 -format end >> $report
  report_checks -scenes $corner -path_delay max -fields {fanout cap slew} -digits 1 >> $report
  report_checks -scenes $corner -path_delay min -group_path_count 5 -format end >> $report
  report_checks -scenes $corner -path_delay min -fields {fanout cap slew} -digits 1 >> $report
}
report_design_area >> $report

source [file join [file dirname [info script]] units.tcl]
write_crossings $design $report
set variant [expr {[info exists ::env(FLOW_VARIANT)] ? $::env(FLOW_VARIANT) : "base"}]
set units [design_units $design $variant]
lappend units "$design (other)" ""

# Cells, area and macros of each unit
foreach {unit prefix} $units {
  dict set cells $unit 0
  dict set area $unit 0.0
  dict set macros $unit {}
}
set dbu [expr {double([[ord::get_db_block] getDbUnitsPerMicron])}]
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master getType] eq "CORE_SPACER"} {
    continue
  }
  set unit [unit_of [$inst getName]]
  dict incr cells $unit
  dict set area $unit [expr {[dict get $area $unit] + [$master getArea] / $dbu / $dbu}]
  if {[$master isBlock]} {
    dict lappend macros $unit [$master getName]
  }
}

# Worst path into each unit at the slow corner, by the cell of its endpoint
set corner [lindex $::env(CORNERS) 0]
foreach {unit prefix} $units {
  dict set endpoints $unit {}
}
set macro_cells [get_cells -quiet -filter "ref_name =~ fakeram*" *]
set macro_pins [get_pins -quiet -filter "direction == input" -of_objects $macro_cells]
foreach pin [concat [all_registers -data_pins] $macro_pins] {
  set name [get_full_name $pin]
  dict lappend endpoints [unit_of [string range $name 0 [string last / $name]-1]] $pin
}
dict lappend endpoints "$design (other)" {*}[all_outputs]

set out [open $report a]
puts $out "\n== Units at $corner (cells, area in um2, macros, worst setup slack in ps, path)"
foreach {unit prefix} $units {
  set unit_macros [dict get $macros $unit]
  set path_text "none"
  set slack "none"
  if {[llength [dict get $endpoints $unit]] > 0} {
    set path [lindex [find_timing_paths -scenes $corner -path_delay max \
      -to [dict get $endpoints $unit] -group_path_count 1 -endpoint_path_count 1] 0]
    if {$path ne ""} {
      set slack [format %.1f [get_property $path slack]]
      set path_text "[get_full_name [get_property $path startpoint]] ->\
        [get_full_name [get_property $path endpoint]]"
    }
  }
  puts $out [format "unit: %s cells %d area %.1f macros %d slack %s path %s" $unit \
    [dict get $cells $unit] [dict get $area $unit] [llength $unit_macros] $slack $path_text]
}

write_macros $out $units $macros

puts $out "\n== Worst path of each unit at $corner"
foreach {unit prefix} $units {
  if {[llength [dict get $endpoints $unit]] > 0} {
    puts $out "\n-- $unit"
    close $out
    report_checks -scenes $corner -path_delay max -to [dict get $endpoints $unit] \
      -fields {fanout cap slew} -digits 1 >> $report
    set out [open $report a]
  }
}
close $out

# Routed designs must also be complete and free of router DRC violations
if {$stage ne "synth"} {
  package require json
  set metrics {}
  foreach step {5_2_route 6_report} {
    set metrics_file [open $::env(LOG_DIR)/$step.json]
    set metrics [dict merge $metrics [json::json2dict [read $metrics_file]]]
    close $metrics_file
  }
  set drc_errors [dict get $metrics detailedroute__route__drc_errors]

  # Count signal nets with two or more pins and no wire
  set nets 0
  set unrouted 0
  foreach net [[ord::get_db_block] getNets] {
    if {[$net getSigType] ne "SIGNAL" || [$net getITermCount] + [$net getBTermCount] < 2} {
      continue
    }
    incr nets
    if {[$net getWire] eq "NULL"} {
      incr unrouted
    }
  }

  set out [open $report a]
  puts $out [format "\nroute: %s nets %d unrouted %d DRC %d" $design $nets $unrouted $drc_errors]
  puts $out [format "layout: %s cells %d area %.1f utilization %.1f" $design \
    [dict get $metrics finish__design__instance__count] \
    [dict get $metrics finish__design__instance__area] \
    [expr {100.0 * [dict get $metrics finish__design__instance__utilization]}]]
  close $out
  puts "timing: $design $nets nets, $unrouted unrouted, router DRC violations $drc_errors"
  if {$drc_errors != 0 || $unrouted != 0} {
    set failed 1
  }
}

puts "timing: report in $report"
if {$stage ne "synth" && $failed} {
  puts "timing: $design FAILED"
  exit 1
}
