# Units of each design

# List the units of a design, most specific first, as instance paths without generate indices
proc design_units {design variant} {
  if {$design eq "lmg_tile"} {
    set port g_port.u_port
    set ctx g_red.u_red_engine.u_ctx
    return [list \
      lmg_tx_ingress     $port.u_tx_pack.u_ingress \
      lmg_tx_result      $port.u_tx_pack.u_result \
      lmg_tx_credit      $port.u_tx_pack.u_credit \
      lmg_tx_arbiter     $port.u_tx_pack.u_arbiter \
      lmg_tx_gearbox     $port.u_tx_pack.u_gearbox \
      lmg_tx_pack        $port.u_tx_pack \
      lmg_replay         $port.u_replay \
      lmg_crc_gen        $port.u_crc_gen \
      lmg_fec_enc        $port.u_fec_enc \
      lmg_phy_adapt      $port.u_phy_adapt \
      lmg_lsm            $port.u_lsm \
      lmg_fec_dec        $port.u_fec_dec \
      lmg_crc_chk        $port.u_crc_chk \
      lmg_rx_reorder     $port.u_rx_order.u_reorder \
      lmg_rx_unpack      $port.u_rx_order.u_unpack \
      lmg_rx_buffer      $port.u_rx_order.g_vc.u_buffer \
      lmg_rx_deliver     $port.u_rx_order.u_deliver \
      lmg_rx_order       $port.u_rx_order \
      lmg_port           $port \
      lmg_red_regs       $ctx.u_regs \
      lmg_red_ctx_table  $ctx.u_table \
      lmg_red_gate       $ctx.u_gate \
      lmg_red_stage_ram  $ctx.g_port.u_stage_ram \
      lmg_red_ctx        $ctx \
      lmg_red_alu        g_red.u_red_engine.u_alu \
      lmg_red_out        g_red.u_red_engine.u_out \
      lmg_red_engine     g_red.u_red_engine \
      lmg_regs           u_regs \
      lmg_apb_bridge     u_apb_bridge \
    ]
  } elseif {$design eq "lmg_red_ctx"} {
    return [list \
      lmg_red_regs       u_regs \
      lmg_red_ctx_table  u_table \
      lmg_red_gate       u_gate \
      lmg_red_stage_ram  g_port.u_stage_ram \
    ]
  } elseif {$design eq "lmg_replay" && $variant in {bottom_up models}} {
    return [list lmg_replay_nak_queue u_nak_queue]
  } elseif {$design eq "lmg_red_alu" && $variant in {bottom_up models}} {
    return [list lmg_red_lane g_stage.u_stage.g_lane.u_lane]
  } elseif {$design eq "lmg_sec" && $variant in {bottom_up models}} {
    return [list \
      lmg_sec_tx_aes   u_tx.u_keystream.g_lane.u_pipe \
      lmg_sec_tx_ghash u_tx.u_ghash \
      lmg_sec_rx_aes   u_rx.u_keystream.g_lane.u_pipe \
      lmg_sec_rx_ghash u_rx_hash.u_ghash \
    ]
  } else {
    return {}
  }
}

# Give the area of a cell in um2, that of a macro from the size in its LEF, as the layout
# database of a flat run does
proc cell_area {name lib_cell} {
  if {![info exists ::macro_sizes]} {
    set ::macro_sizes {}
    foreach lef [expr {[info exists ::env(ADDITIONAL_LEFS)] ? $::env(ADDITIONAL_LEFS) : {}}] {
      set file [open $lef]
      set text [read $file]
      close $file
      foreach {match macro width height} [regexp -all -inline \
          {\nMACRO\s+(\S+).*?SIZE\s+([0-9.]+)\s+BY\s+([0-9.]+)} $text] {
        dict set ::macro_sizes $macro [expr {$width * $height}]
      }
    }
  }
  if {[dict exists $::macro_sizes $name]} {
    return [dict get $::macro_sizes $name]
  }
  return [get_property $lib_cell area]
}

# Name the unit of an instance path
proc unit_of {name} {
  regsub -all {\\} $name {} name
  regsub -all {\[[0-9]+\]} [string map {/ .} $name] {} name
  foreach {unit prefix} $::units {
    if {$prefix eq "" || [string match "$prefix.*" $name]} {
      return $unit
    }
  }
}

# Write the macros of every unit by shape, and their total
proc write_macros {out units macros} {
  puts $out "\n== Macros"
  set macro_count {}
  foreach {unit prefix} $units {
    foreach macro [dict get $macros $unit] {
      dict incr macro_count $macro
    }
  }
  dict for {macro count} $macro_count {
    puts $out "macro: $macro $count"
  }
  puts $out "macros: [::tcl::mathop::+ 0 {*}[dict values $macro_count]]"
}

# Read the libraries of one corner and a flat leaf netlist
proc read_leaf {corner netlist leaf} {
  define_corners $corner
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
  read_verilog $netlist
  link_design $leaf
}

# Write the worst setup slack of the bounded paths between pclk and the core clocks
proc write_crossings {design report} {
  if {[llength [get_clocks -quiet pclk]] == 0} {
    return
  }
  set core_clocks [get_clocks {clk clk_port}]
  set out [open $report a]
  foreach corner $::env(CORNERS) {
    foreach {name from to} [list "pclk to clk" [get_clocks pclk] $core_clocks \
                                 "clk to pclk" $core_clocks [get_clocks pclk]] {
      set path [lindex [find_timing_paths -scenes $corner -path_delay max -from $from -to $to \
        -group_path_count 1 -endpoint_path_count 1] 0]
      set text "none"
      if {$path ne ""} {
        set text [format "slack %.1f ps path %s -> %s" [get_property $path slack] \
          [get_full_name [get_property $path startpoint]] \
          [get_full_name [get_property $path endpoint]]]
      }
      set line "crossing: $design $corner $name $text"
      puts $line
      puts $out $line
    }
  }
  close $out
}
