# Timing of a glue netlist with its leaves as timing models

source [file join [file dirname [info script]] units.tcl]

set design $::env(DESIGN_NAME)
set corners $::env(CORNERS)
set leaf_dir $::env(LMG_LEAF_DIR)
set slew_dir $::env(LMG_SLEW_DIR)
set pass $::env(LMG_PASS)
set report $::env(REPORTS_DIR)/synth_timing.rpt
puts "timing models: $design pass $pass from $::env(LMG_GLUE)"

# In the second pass, take the models of the leaves with slow inputs from their run at the
# slews of the design
set redone {}
if {$pass == 2} {
  set data [open $slew_dir/slow_leaves]
  set redone [split [string trim [read $data]] \n]
  close $data
}
proc model_dir {leaf} {
  return [expr {[lsearch -exact $::redone $leaf] >= 0 ? $::slew_dir : $::leaf_dir}]
}

# Check that every leaf has its netlist, models and figures
set leaves {}
set missing {}
foreach {name module params} $::env(LMG_LEAVES) {
  set files [list $leaf_dir/$name.v]
  foreach corner $corners {
    lappend files $leaf_dir/$name.$corner.timing $leaf_dir/$name.$corner.paths
    lappend files [model_dir $name]/$name.$corner.lib
    if {[lsearch -exact $redone $name] >= 0} {
      lappend files $slew_dir/$name.$corner.slew
    }
  }
  foreach file $files {
    if {![file exists $file]} {
      puts "timing models: leaf $name has no $file"
      lappend missing $name
    }
  }
  lappend leaves $name
}
foreach name $redone {
  if {[lsearch -exact $leaves $name] < 0} {
    puts "timing models: FAILED: $name in $slew_dir/slow_leaves is no leaf of $design"
    exit 1
  }
}
if {[llength $missing] > 0} {
  puts "timing models: FAILED: missing leaves [lsort -unique $missing]"
  exit 1
}
if {![file exists $::env(LMG_GLUE)]} {
  puts "timing models: FAILED: no glue netlist $::env(LMG_GLUE)"
  exit 1
}

# Read the cell libraries and the leaf models of every corner, then the glue
define_corners {*}$corners
foreach corner $corners {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
  foreach leaf $leaves {
    read_liberty -corner $corner [model_dir $leaf]/$leaf.$corner.lib
  }
}
read_verilog $::env(LMG_GLUE)
link_design $design
read_sdc $::env(SDC_FILE)

# Resets are buffered only at placement, so only data pins are timed here
set_false_path -to [all_registers -async_pins]

# Read the figures of each leaf
foreach leaf $leaves {
  set instances($leaf) [get_cells -quiet -filter "ref_name == $leaf" *]
  if {[llength $instances($leaf)] == 0} {
    puts "timing models: FAILED: leaf $leaf has no instance in $design"
    exit 1
  }
  set scopes($leaf) {}
  foreach corner $corners {
    set data [open $leaf_dir/$leaf.$corner.timing]
    while {[gets $data line] >= 0} {
      if {[lindex $line 0] eq "corner"} {
        set internal($leaf,$corner) [lrange $line 2 5]
      } elseif {[lindex $line 0] eq "slew"} {
        set model_slew($leaf,$corner,[lindex $line 1]) [lindex $line 2]
      } elseif {$corner eq [lindex $corners 0]} {
        lappend scopes($leaf) [lrange $line 1 end]
      }
    }
    close $data
    if {[lsearch -exact $redone $leaf] >= 0} {
      set data [open $slew_dir/$leaf.$corner.slew]
      while {[gets $data line] >= 0} {
        set model_slew($leaf,$corner,[lindex $line 1]) [lindex $line 2]
      }
      close $data
    }
  }
  set data [open $leaf_dir/$leaf.[lindex $corners 0].paths]
  set scope_text {}
  set scope ""
  foreach line [split [read $data] \n] {
    if {[regexp {^-- scope \{(.*)\}$} $line -> scope]} {
      continue
    }
    dict append scope_text $scope "$line\n"
  }
  close $data
  set paths($leaf) $scope_text
}

set out [open $report w]
puts $out "$design after synth with leaf timing models"
close $out

# Report each corner. The design figure is the worse of the glue with the leaf boundaries
# and the inside of every leaf, whose negative slacks count once per instance.
foreach corner $corners {
  set setup_ws [sta::worst_slack -scene $corner -max]
  set setup_tns [sta::total_negative_slack -scene $corner -max]
  set hold_ws [sta::worst_slack -scene $corner -min]
  set hold_tns [sta::total_negative_slack -scene $corner -min]
  set lines [list [format "boundary: %s %s setup WNS %.1f TNS %.1f hold WNS %.1f TNS %.1f ps" \
    $design $corner $setup_ws $setup_tns $hold_ws $hold_tns]]
  set setup_from "glue and leaf boundaries"
  set hold_from "glue and leaf boundaries"
  foreach leaf $leaves {
    lassign $internal($leaf,$corner) leaf_setup_ws leaf_setup_tns leaf_hold_ws leaf_hold_tns
    set count [llength $instances($leaf)]
    lappend lines [format "leaf: %s instances %d internal %s setup WNS %.1f TNS %.1f hold WNS %.1f TNS %.1f ps" \
      $leaf $count $corner $leaf_setup_ws $leaf_setup_tns $leaf_hold_ws $leaf_hold_tns]
    if {$leaf_setup_ws < $setup_ws} {
      set setup_ws $leaf_setup_ws
      set setup_from "inside leaf $leaf"
    }
    if {$leaf_hold_ws < $hold_ws} {
      set hold_ws $leaf_hold_ws
      set hold_from "inside leaf $leaf"
    }
    set setup_tns [expr {$setup_tns + $count * $leaf_setup_tns}]
    set hold_tns [expr {$hold_tns + $count * $leaf_hold_tns}]
  }
  set line [format "timing: %s synth %s setup WNS %.1f TNS %.1f hold WNS %.1f TNS %.1f ps" \
    $design $corner $setup_ws $setup_tns $hold_ws $hold_tns]
  puts $line
  lappend lines $line "worst: $corner setup $setup_from" "worst: $corner hold $hold_from"
  set out [open $report a]
  puts $out [join $lines \n]
  close $out
  report_checks -scenes $corner -path_delay max -group_path_count 5 -format end >> $report
  report_checks -scenes $corner -path_delay max -fields {fanout cap slew} -digits 1 >> $report
  report_checks -scenes $corner -path_delay min -group_path_count 5 -format end >> $report
  report_checks -scenes $corner -path_delay min -fields {fanout cap slew} -digits 1 >> $report
}

write_crossings $design $report

# Take the slew of every leaf input pin at each corner, worst over the instances of its leaf.
# The margins of a model hold for the slews of its own run only, so the slack through an
# input that switches more slowly in the design is optimistic.
set leaf_cells [concat {*}[lmap leaf $leaves {set instances($leaf)}]]
set slow_inputs {}
set slow_leaves {}
foreach cell $leaf_cells {
  set leaf [get_property $cell ref_name]
  foreach pin [get_pins -quiet -filter "direction == input" -of_objects $cell] {
    set name [get_full_name $pin]
    set port [string range $name [string last / $name]+1 end]
    set vertex [lindex [$pin vertices] 0]
    foreach corner $corners {
      if {![info exists model_slew($leaf,$corner,$port)]} {
        continue
      }
      set scene [sta::find_scenes_matching $corner]
      set values {}
      foreach {edge limit} {rise max fall max rise min fall min} {
        set value [$vertex slew_scenes_string $edge $scene $limit 0 3]
        if {![string is double -strict $value]} {
          puts "timing models: FAILED: no $edge $limit slew of $name at $corner"
          exit 1
        }
        lappend values $value
      }
      if {[info exists design_slew($leaf,$corner,$port)]} {
        lassign $design_slew($leaf,$corner,$port) rise_max fall_max rise_min fall_min
        set values [list [expr {max($rise_max, [lindex $values 0])}] \
          [expr {max($fall_max, [lindex $values 1])}] \
          [expr {min($rise_min, [lindex $values 2])}] [expr {min($fall_min, [lindex $values 3])}]]
      }
      set design_slew($leaf,$corner,$port) $values
      set slew [expr {max([lindex $values 0], [lindex $values 1])}]
      set model $model_slew($leaf,$corner,$port)
      if {$slew > $model + 10.0} {
        if {$corner eq [lindex $corners 0]} {
          lappend slow_inputs [list [expr {$slew - $model}] $name $slew $model]
        }
        if {[lsearch -exact $slow_leaves $leaf] < 0} {
          lappend slow_leaves $leaf
        }
      }
    }
  }
}

proc file_text {path} {
  set data [open $path]
  set text [read $data]
  close $data
  return $text
}

# After the first pass, write the design slews of each leaf with slow inputs for its second
# model run, and stop. A slew file is replaced only when it changed, so that the model of its
# leaf runs again only then.
if {$pass == 1} {
  file mkdir $slew_dir
  foreach leaf $slow_leaves {
    set data [open $slew_dir/$leaf.slews.new w]
    foreach corner $corners {
      foreach key [lsort [array names design_slew "$leaf,$corner,*"]] {
        puts $data [list $corner [lindex [split $key ,] 2] {*}$design_slew($key)]
      }
    }
    close $data
    set file $slew_dir/$leaf.slews
    if {[file exists $file] && [file_text $file] eq [file_text $file.new]} {
      file delete $file.new
    } else {
      file rename -force $file.new $file
    }
  }
  set data [open $slew_dir/slow_leaves w]
  puts -nonewline $data [join [lmap leaf $slow_leaves {string cat $leaf \n}] ""]
  close $data
  puts "timing models: first pass, [llength $slow_leaves] leaves with slow inputs: $slow_leaves"
  exit 0
}

set out [open $report a]
puts $out "\n== Leaf inputs slower than in their model at [lindex $corners 0]"
puts $out "design slews: [llength $redone] leaves [lsort $redone]"
puts $out "slow inputs: [llength $slow_inputs]"
foreach input [lrange [lsort -real -decreasing -index 0 $slow_inputs] 0 9] {
  lassign $input over name slew model
  puts $out [format "slow input: %s slew %.1f ps, %.1f ps in the model" $name $slew $model]
}
close $out

set units [design_units $design models]
lappend units "$design (other)" ""

# Start every unit empty
set corner [lindex $corners 0]
foreach {unit prefix} $units {
  dict set cells $unit 0
  dict set area $unit 0.0
  dict set macros $unit {}
  dict set endpoints $unit {}
  dict set inside $unit {}
}

# Count the glue cells
foreach cell [get_cells *] {
  set ref [get_property $cell ref_name]
  if {[lsearch -exact $leaves $ref] >= 0} {
    continue
  }
  if {![info exists ref_area($ref)]} {
    set ref_area($ref) [cell_area $ref [get_lib_cells -of_objects $cell]]
  }
  set unit [unit_of [get_name $cell]]
  dict incr cells $unit
  dict set area $unit [expr {[dict get $area $unit] + $ref_area($ref)}]
  if {[string match fakeram* $ref]} {
    dict lappend macros $unit $ref
  }
}

# Add every scope of every leaf instance to the unit that holds it, with its inside worst path
foreach leaf $leaves {
  foreach instance $instances($leaf) {
    set path [get_name $instance]
    foreach scope $scopes($leaf) {
      lassign $scope name scope_cells scope_area scope_macros slack path_text
      set unit [unit_of [expr {$name eq "" ? "$path.x" : "$path.$name.x"}]]
      dict incr cells $unit $scope_cells
      dict set area $unit [expr {[dict get $area $unit] + $scope_area}]
      dict lappend macros $unit {*}$scope_macros
      if {$slack ne "none"} {
        dict lappend inside $unit [list $slack $leaf $path $name $path_text]
      }
    }
  }
}

# Sort the glue endpoints and the leaf inputs by unit
set macro_cells [get_cells -quiet -filter "ref_name =~ fakeram*" *]
set macro_pins [get_pins -quiet -filter "direction == input" -of_objects $macro_cells]
foreach cell $leaf_cells {
  set leaf_instance([get_name $cell]) 1
}
foreach pin [concat [all_registers -data_pins] $macro_pins] {
  set name [get_full_name $pin]
  set instance [string range $name 0 [string last / $name]-1]
  if {![info exists leaf_instance($instance)]} {
    dict lappend endpoints [unit_of $instance] $pin
  }
}
foreach cell $leaf_cells {
  dict lappend endpoints [unit_of "[get_name $cell].x"] \
    {*}[get_pins -quiet -filter "direction == input" -of_objects $cell]
}
dict lappend endpoints "$design (other)" {*}[all_outputs]

# Worst setup path of each unit at the slow corner, at the boundary or inside a leaf
set out [open $report a]
puts $out "\n== Units at $corner (cells, area in um2, macros, worst setup slack in ps, path)"
foreach {unit prefix} $units {
  set slack none
  set path_text none
  dict set worst $unit {}
  if {[llength [dict get $endpoints $unit]] > 0} {
    set path [lindex [find_timing_paths -scenes $corner -path_delay max \
      -to [dict get $endpoints $unit] -group_path_count 1 -endpoint_path_count 1] 0]
    if {$path ne ""} {
      set slack [get_property $path slack]
      set path_text "[get_full_name [get_property $path startpoint]] ->\
        [get_full_name [get_property $path endpoint]]"
      dict set worst $unit boundary
    }
  }
  foreach candidate [dict get $inside $unit] {
    lassign $candidate leaf_slack leaf path name leaf_path
    if {$slack eq "none" || $leaf_slack < $slack} {
      set slack $leaf_slack
      set path_text "$path/[lindex $leaf_path 0] -> $path/[lindex $leaf_path 1] inside leaf $leaf"
      dict set worst $unit $candidate
    }
  }
  if {$slack ne "none"} {
    set slack [format %.1f $slack]
  }
  puts $out [format "unit: %s cells %d area %.1f macros %d slack %s path %s" $unit \
    [dict get $cells $unit] [dict get $area $unit] [llength [dict get $macros $unit]] \
    $slack $path_text]
}

write_macros $out $units $macros

puts $out "\n== Worst path of each unit at $corner"
foreach {unit prefix} $units {
  set source [dict get $worst $unit]
  if {$source eq "boundary"} {
    puts $out "\n-- $unit"
    close $out
    report_checks -scenes $corner -path_delay max -to [dict get $endpoints $unit] \
      -fields {fanout cap slew} -digits 1 >> $report
    set out [open $report a]
  } elseif {$source ne ""} {
    lassign $source leaf_slack leaf path name
    puts $out "\n-- $unit"
    puts $out "Inside leaf $leaf at instance $path, as timed by the run of the leaf"
    puts -nonewline $out [dict get $paths($leaf) $name]
  }
}
close $out
puts "timing models: report in $report"
