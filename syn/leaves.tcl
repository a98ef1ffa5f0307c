# Leaves of a bottom-up run as black boxes

# Read the ports of every leaf netlist
foreach {name module instances} $::env(LMG_LEAVES) {
  read_verilog -lib $::env(LMG_LEAF_DIR)/$name.v
  dict set used $name 0
  dict lappend leaves_of $module $name
}

# Point each elaborated copy of a leaf at the netlist of its parameter set. Elaboration names a
# copy after its instance path, so the leaf is found from the instance name wherever a module
# has more than one leaf.
foreach copy [tee -q -s result.string select -list-mod *] {
  if {![regexp {^([^$]+)\$.*\.([^.]+)$} $copy -> module instance]} {
    continue
  }
  set targets {}
  foreach {name leaf_module instances} $::env(LMG_LEAVES) {
    if {$leaf_module eq $module && ([llength $instances] == 0 || $instance in $instances)} {
      lappend targets $name
    }
  }
  if {[llength $targets] == 0 && [dict exists $leaves_of $module]} {
    error "leaves: instance $instance of $module is in no instance list of its leaves"
  }
  if {[llength $targets] > 1} {
    error "leaves: instance $instance of $module matches leaves $targets"
  }
  if {[llength $targets] == 1} {
    set target [lindex $targets 0]
    puts "leaves: $copy -> $target"
    chtype -map $copy $target
    dict incr used $target
  }
}

# Every leaf must be used
dict for {name count} $used {
  if {$count == 0} {
    error "leaves: leaf $name has no instance in $::env(DESIGN_NAME)"
  }
}

# Drop the elaborated bodies and check the leaf ports against the instances
set log [tee -s result.string hierarchy -check -top $::env(DESIGN_NAME)]
if {[string match "*Resizing cell port*" $log]} {
  error "leaves: a leaf netlist port differs in width from its instance"
}
