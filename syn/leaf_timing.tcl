# Timing and timing models of one leaf

set leaf $::env(LMG_LEAF)
set netlist $::env(LMG_LEAF_DIR)/$leaf.v
set out_dir $::env(LMG_LEAF_DIR)
source [file join [file dirname [info script]] units.tcl]
set corner $::env(LMG_CORNER)
puts "leaf timing: $leaf at $corner from $netlist"

# Read the libraries of the one corner and the leaf netlist. The model writer takes the
# combinational and clock-to-output delays of every corner of the run, so each corner has
# its own run.
read_leaf $corner $netlist $leaf
read_sdc $::env(SDC_FILE)

# Resets are buffered only at placement, so only data pins are timed, as in the tile
set_false_path -to [all_registers -async_pins]

# Write the model, which moves the port delays and loads aside while it runs
set start [clock milliseconds]
write_timing_model -scene $corner -library_name ${leaf}_$corner -cell_name $leaf \
  $out_dir/$leaf.$corner.lib.new
puts [format "leaf timing: %s model at %s in %.1f s" $leaf $corner \
  [expr {([clock milliseconds] - $start) / 1000.0}]]

# Keep only the paths inside the leaf, which the models leave out
set_false_path -from [all_inputs -no_clocks]
set_false_path -to [all_outputs]

# Name the scope of a cell of the flat netlist, which is its hierarchical name without
# indices and without the last part
proc scope_of {name} {
  regsub -all {\\} $name {} name
  regsub -all {\[[0-9]+\]} [string map {/ .} $name] {} name
  set dot [string last . $name]
  return [expr {$dot < 0 ? "" : [string range $name 0 [expr {$dot - 1}]]}]
}

# Count cells, area and macros of each scope
set scopes {}
foreach cell [get_cells *] {
  set scope [scope_of [get_name $cell]]
  set ref [get_property $cell ref_name]
  if {![info exists ref_area($ref)]} {
    set ref_area($ref) [cell_area $ref [get_lib_cells -of_objects $cell]]
  }
  if {![dict exists $scopes $scope]} {
    dict set scopes $scope [dict create cells 0 area 0.0 macros {} endpoints {}]
  }
  dict with scopes $scope {
    incr cells
    set area [expr {$area + $ref_area($ref)}]
    if {[string match fakeram* $ref]} {
      lappend macros $ref
    }
  }
}

# Sort the internal endpoints by scope
set macro_cells [get_cells -quiet -filter "ref_name =~ fakeram*" *]
set macro_pins [get_pins -quiet -filter "direction == input" -of_objects $macro_cells]
foreach pin [concat [all_registers -data_pins] $macro_pins] {
  set name [get_full_name $pin]
  set scope [scope_of [string range $name 0 [string last / $name]-1]]
  dict with scopes $scope {
    lappend endpoints $pin
  }
}

# Write the figures that the tile run reads, and the worst path of each scope
set data [open $out_dir/$leaf.$corner.timing.new w]
set paths $out_dir/$leaf.$corner.paths.new
close [open $paths w]
set setup_ws [sta::worst_slack -scene $corner -max]
set setup_tns [sta::total_negative_slack -scene $corner -max]
set hold_ws [sta::worst_slack -scene $corner -min]
set hold_tns [sta::total_negative_slack -scene $corner -min]
puts [format "leaf timing: %s internal %s setup WNS %.1f TNS %.1f hold WNS %.1f TNS %.1f ps" \
  $leaf $corner $setup_ws $setup_tns $hold_ws $hold_tns]
puts $data [list corner $corner $setup_ws $setup_tns $hold_ws $hold_tns]
# Write the slew of each input bit, which the setup and hold margins of the model assume
foreach port [all_inputs -no_clocks] {
  set slew [expr {max([get_property $port slew_max_rise], [get_property $port slew_max_fall])}]
  puts $data [list slew [get_full_name $port] $slew]
}

dict for {scope figures} $scopes {
  set slack none
  set path_text none
  set endpoints [dict get $figures endpoints]
  if {[llength $endpoints] > 0} {
    set path [lindex [find_timing_paths -scenes $corner -path_delay max -to $endpoints \
      -group_path_count 1 -endpoint_path_count 1] 0]
    if {$path ne ""} {
      set slack [get_property $path slack]
      set path_text [list [get_full_name [get_property $path startpoint]] \
        [get_full_name [get_property $path endpoint]]]
      set out [open $paths a]
      puts $out "-- scope {$scope}"
      close $out
      report_checks -scenes $corner -path_delay max -to $endpoints \
        -fields {fanout cap slew} -digits 1 >> $paths
    }
  }
  puts $data [list scope $scope [dict get $figures cells] [dict get $figures area] \
    [dict get $figures macros] $slack $path_text]
}
close $data

# Replace the results only when complete
file rename -force $out_dir/$leaf.$corner.lib.new $out_dir/$leaf.$corner.lib
file rename -force $paths $out_dir/$leaf.$corner.paths
file rename -force $out_dir/$leaf.$corner.timing.new $out_dir/$leaf.$corner.timing
puts "leaf timing: $leaf at $corner done"
