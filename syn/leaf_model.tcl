# Timing model of one leaf at the input slews of its design

set leaf $::env(LMG_LEAF)
set netlist $::env(LMG_LEAF_DIR)/$leaf.v
set out_dir $::env(LMG_SLEW_DIR)
set corner $::env(LMG_CORNER)
source [file join [file dirname [info script]] units.tcl]
puts "leaf model: $leaf at $corner from $netlist with the slews of $out_dir/$leaf.slews"

# Read the libraries of the one corner and the leaf netlist
read_leaf $corner $netlist $leaf

# Read the constraints without their input driver. The design slews take its place, and the
# glue already times the cell that drives each leaf input.
rename set_driving_cell lmg_set_driving_cell
proc set_driving_cell {args} {}
read_sdc $::env(SDC_FILE)
rename set_driving_cell {}
rename lmg_set_driving_cell set_driving_cell
set_false_path -to [all_registers -async_pins]

# Set the worst slew of each input over the leaf instances of the design
set count 0
set data [open $out_dir/$leaf.slews]
while {[gets $data line] >= 0} {
  lassign $line line_corner name rise_max fall_max rise_min fall_min
  if {$line_corner ne $corner} {
    continue
  }
  set port [get_ports -quiet $name]
  if {[llength $port] != 1} {
    puts "leaf model: FAILED: $leaf has no single input $name"
    exit 1
  }
  set_input_transition -rise -max $rise_max $port
  set_input_transition -fall -max $fall_max $port
  set_input_transition -rise -min $rise_min $port
  set_input_transition -fall -min $fall_min $port
  incr count
}
close $data
if {$count == 0} {
  puts "leaf model: FAILED: no slews of $leaf at $corner"
  exit 1
}
puts "leaf model: $count input slews set"

# Write the model and the input slews that it assumes
set start [clock milliseconds]
write_timing_model -scene $corner -library_name ${leaf}_$corner -cell_name $leaf \
  $out_dir/$leaf.$corner.lib.new
puts [format "leaf model: %s at %s in %.1f s" $leaf $corner \
  [expr {([clock milliseconds] - $start) / 1000.0}]]
set data [open $out_dir/$leaf.$corner.slew.new w]
foreach port [all_inputs -no_clocks] {
  set slew [expr {max([get_property $port slew_max_rise], [get_property $port slew_max_fall])}]
  puts $data [list slew [get_full_name $port] $slew]
}
close $data

# Replace the results only when complete
file rename -force $out_dir/$leaf.$corner.lib.new $out_dir/$leaf.$corner.lib
file rename -force $out_dir/$leaf.$corner.slew.new $out_dir/$leaf.$corner.slew
puts "leaf model: $leaf at $corner done"
