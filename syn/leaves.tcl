# Leaves of a bottom-up run as black boxes

# Read the ports of every leaf netlist, in place of the black box of the front end
foreach {name module params} $::env(LMG_LEAVES) {
  read_verilog -lib -overwrite $::env(LMG_LEAF_DIR)/$name.v
  dict set used $name 0
  dict lappend leaves_of $module $name $params
}

# Point each black-box cell of a leaf module at the leaf whose parameters it has
dict for {module leaves} $leaves_of {
  foreach path [tee -q -s result.string select -list t:$module] {
    regexp {^([^/]+)/(.+)$} $path -> parent cell
    set targets {}
    foreach {name params} $leaves {
      set match 1
      foreach {key value} $params {
        if {[rtlil::get_param -uint $parent $cell $key] != $value} {
          set match 0
        }
      }
      if {$match} {
        lappend targets $name
      }
    }
    if {[llength $targets] != 1} {
      error "leaves: $path matches leaves {$targets} of $module"
    }
    rtlil::set_attr -string $parent $cell lmg_leaf [lindex $targets 0]
    dict incr used [lindex $targets 0]
  }
  foreach {name params} $leaves {
    chtype -map $module $name a:lmg_leaf=$name

    # Drop the parameters, which a netlist has none of
    set dump [tee -q -s result.string dump a:lmg_leaf=$name]
    foreach parameter [lsort -unique [regexp -all -inline {parameter \\[^ ]+} $dump]] {
      setparam -unset [string range $parameter 11 end] a:lmg_leaf=$name
    }
  }
}

# Point every elaborated copy of a module with type parameters at its only leaf. Such a
# module cannot be a black box of the front end, and its copies carry no parameter values.
foreach copy [tee -q -s result.string select -list-mod *] {
  if {[regexp {^([^$]+)\$} $copy -> module] && [dict exists $leaves_of $module]} {
    set leaves [dict get $leaves_of $module]
    if {[llength $leaves] != 2} {
      error "leaves: $module has type parameters and more than one leaf"
    }
    chtype -map $copy [lindex $leaves 0]
    dict incr used [lindex $leaves 0]
  }
}

# Every leaf must be used
dict for {name count} $used {
  if {$count == 0} {
    error "leaves: leaf $name has no instance in $::env(DESIGN_NAME)"
  }
  puts "leaves: $name has $count instances"
}

# Drop the elaborated bodies and check the leaf ports against the instances
set log [tee -s result.string hierarchy -check -top $::env(DESIGN_NAME)]
if {[string match "*Resizing cell port*" $log]} {
  error "leaves: a leaf netlist port differs in width from its instance"
}
