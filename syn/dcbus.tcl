# =============================================================================
# dcbus.tcl : core column timing with wires and repeaters
# =============================================================================

foreach lib $::env(ERC_LIBS) {
  read_liberty $lib
}

# -----------------------------------------------------------------------------
# Core timing model
# -----------------------------------------------------------------------------
if {$::env(ERC_STEP) eq "model"} {
  read_verilog $::env(ERC_NETLIST)
  link_design erc_core
  read_sdc syn/erc_core.sdc
  write_timing_model -library_name erc_core_model -cell_name erc_core $::env(ERC_MODEL)
  puts "== model of erc_core written"
  exit
}

# -----------------------------------------------------------------------------
# Column
# -----------------------------------------------------------------------------
read_liberty $::env(ERC_MODEL)
read_verilog $::env(ERC_NETLIST)
link_design erc_matrix
read_sdc syn/erc_matrix.sdc

set core_height 400.0
set layer       $::env(ERC_LAYER)
set spacing     $::env(ERC_SPACING)
set repeater    [get_lib_cells */$::env(ERC_REPEATER)]
set period      [get_property [get_clocks clk_bx] period]

# Wire RC per um of the layer from the platform's own table
set wire_res ""
set wire_cap ""
set setrc [open $::env(ERC_SETRC)]
foreach line [split [read $setrc] "\n"] {
  regexp "^set_layer_rc -layer $layer -resistance (\\S+) -capacitance (\\S+)" $line -> wire_res wire_cap
}
close $setrc
if {$wire_res eq ""} {
  puts "== FAIL: no RC of layer $layer in $::env(ERC_SETRC)"
  exit 1
}

# Every pin sits at the middle of its core row. The matrix root and the feet
# sit one core height below row 0, which adds half a core height to every
# foot path.
proc row_of {pin} {
  if {[regexp {g_crow\[([0-9]+)\]} [get_full_name [$pin instance]] -> row]} {
    return $row
  }
  return -1
}

proc pin_cap {pin} {
  return [get_property [$pin liberty_port] capacitance]
}

# -----------------------------------------------------------------------------
# Repeated wires
# -----------------------------------------------------------------------------
# A net whose pins lie in different core rows gets a repeater next to its
# driver for each direction, and one more every ERC_SPACING um, rounded to a
# whole number of segments per core row. The loads of a row hang on the
# segment that ends there. Each segment is a pi model of the layer's RC with
# the Elmore delay of its far end. Nets from a core to
# the feet that touch no bus slice (status and readback) are left without
# wire, because they hold most of the 17,000 crossing nets and are no part of
# the bus, so paths into the status and readback registers are not reported.
set segments_per_row [expr {max(1, int(round($core_height / $spacing)))}]
set spacing [expr {$core_height / $segments_per_row}]
set segment_res [expr {$wire_res * $spacing}]
set segment_cap [expr {$wire_cap * $spacing}]
set count 0
set wired 0
set chain_drivers {}

proc add_repeater {input_net} {
  global repeater count
  incr count
  set inst [sta::make_instance_cmd "erc_rep_$count" $repeater [sta::top_instance]]
  set out [sta::make_net_cmd "erc_rep_net_$count" [sta::top_instance]]
  set pin_a [$inst find_pin A]
  set pin_y [$inst find_pin Y]
  sta::connect_pin_cmd $inst [$pin_a port] $input_net
  sta::connect_pin_cmd $inst [$pin_y port] $out
  return [list $pin_a $pin_y $out]
}

proc end_segment {driver ends} {
  global segment_res segment_cap
  set end_cap 0.0
  foreach pin $ends {
    set end_cap [expr {$end_cap + [pin_cap $pin]}]
  }
  sta::set_pi_model $driver [expr {$segment_cap / 2}] $segment_res [expr {$segment_cap / 2}]
  set elmore [expr {$segment_res * ($segment_cap / 2 + $end_cap)}]
  foreach pin $ends {
    sta::set_elmore $driver $pin $elmore
  }
}

foreach net [get_nets *] {
  set drivers [sta::net_driver_pins $net]
  if {[llength $drivers] != 1 || [[lindex $drivers 0] is_top_level_port]} {
    continue
  }
  set driver_name [get_full_name [[lindex $drivers 0] instance]]
  set on_slice [string match *.u_bus.* $driver_name]
  foreach load [sta::net_load_pins $net] {
    if {[string match *.u_bus.* [get_full_name [$load instance]]]} {
      set on_slice 1
    }
  }
  if {[string match *.u_core $driver_name] && !$on_slice} {
    continue
  }
  set origin [row_of [lindex $drivers 0]]
  set far(1) 0
  set far(-1) 0
  array unset at
  foreach load [sta::net_load_pins $net] {
    if {[$load is_top_level_port]} {
      continue
    }
    set rows [expr {[row_of $load] - $origin}]
    if {$rows != 0} {
      set dir [expr {$rows > 0 ? 1 : -1}]
      lappend at($dir,[expr {abs($rows)}]) $load
      if {abs($rows) > $far($dir)} {
        set far($dir) [expr {abs($rows)}]
      }
    }
  }
  foreach dir {1 -1} {
    if {$far($dir) == 0} {
      continue
    }
    incr wired
    if {$on_slice} {
      lappend chain_drivers [lindex $drivers 0]
    }
    foreach key [array names at "$dir,*"] {
      foreach load $at($key) {
        sta::disconnect_pin_cmd $load
      }
    }
    lassign [add_repeater $net] - driver out
    for {set step 1} {$step <= $far($dir) * $segments_per_row} {incr step} {
      set ends {}
      set next ""
      if {$step < $far($dir) * $segments_per_row} {
        lassign [add_repeater $out] next_in next_driver next
        lappend ends $next_in
      }
      if {$step % $segments_per_row == 0 && [info exists at($dir,[expr {$step / $segments_per_row}])]} {
        foreach load $at($dir,[expr {$step / $segments_per_row}]) {
          sta::connect_pin_cmd [$load instance] [$load port] $out
          lappend ends $load
        }
      }
      end_segment $driver $ends
      if {$next ne ""} {
        set driver $next_driver
        set out $next
      }
    }
  }
}
puts [format "== wires: layer %s, %.4f kohm/um, %.4f fF/um, %s every %.0f um, %d nets across core rows, %d repeaters" \
  $layer $wire_res $wire_cap [get_name $repeater] $spacing $wired $count]
if {[llength $chain_drivers] == 0} {
  puts "== FAIL: no bus slice net crosses a core row"
  exit 1
}

# -----------------------------------------------------------------------------
# Worst paths
# -----------------------------------------------------------------------------
# A path is split into hops where it passes from one core row to the next.
# The up and down legs are told apart by the direction of the hop.
proc hops {path} {
  set last ""
  set entry 0.0
  set up {}
  set down {}
  foreach point [get_property $path points] {
    set pin [get_property $point pin]
    if {[$pin is_top_level_port] || [string match erc_rep_* [get_full_name [$pin instance]]]} {
      continue
    }
    set row [row_of $pin]
    set arrival [get_property $point arrival]
    if {$last ne "" && $row != $last} {
      set delay [expr {($arrival - $entry) / abs($row - $last)}]
      for {set i 0} {$i < abs($row - $last)} {incr i} {
        if {$row > $last} {
          lappend up $delay
        } else {
          lappend down $delay
        }
      }
      set entry $arrival
    }
    if {$last eq ""} {
      set entry $arrival
    }
    set last $row
  }
  return [list $up $down]
}

proc leg {name delays} {
  if {[llength $delays] == 0} {
    return "$name none"
  }
  set sum 0.0
  foreach delay $delays {
    set sum [expr {$sum + $delay}]
  }
  return [format "%s %d hops, %.1f ps, %.1f ps a hop, worst %.1f ps" $name [llength $delays] $sum \
    [expr {$sum / [llength $delays]}] [tcl::mathfunc::max {*}$delays]]
}

proc report_worst {title paths} {
  if {[llength $paths] == 0} {
    puts "== $title: no path"
    return
  }
  set path [lindex $paths 0]
  lassign [hops $path] up down
  set arrival [get_property [lindex [get_property $path points] end] arrival]
  puts [format "== %s: slack %.1f ps, arrival %.1f ps, %s to %s" $title [get_property $path slack] \
    $arrival [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
  puts "==   [leg up $up]; [leg down $down]"
}

set feet [get_pins -of_objects [get_cells o_foot*] -filter "direction == input"]
set cores [get_pins -of_objects [get_cells *u_core] -filter "direction == input"]
set roots [get_pins -of_objects [get_cells {bcast_r* pcfg_r*}] -filter "direction == output"]

# In STREAM the grant paths also start at the root, so the broadcast is
# reported into the broadcast and configuration pins only
set root_loads {}
foreach pin $cores {
  if {[string match *u_core/i_bcast* [get_full_name $pin]] || [string match *u_core/i_pcfg* [get_full_name $pin]]} {
    lappend root_loads $pin
  }
}
if {[llength $root_loads] == 0} {
  puts "== FAIL: no broadcast pin on a core"
  exit 1
}

puts [format "== corner %s, clock period %.0f ps" $::env(ERC_CORNER) $period]
report_worst "chain to the feet" [find_timing_paths -path_delay max -through $chain_drivers -to $feet]
report_worst "chain to the cores" [find_timing_paths -path_delay max -through $chain_drivers -to $cores]
report_worst "broadcast to the cores" [find_timing_paths -path_delay max -from $roots -to $root_loads]

report_checks -path_delay max -through $chain_drivers -group_path_count 10 -endpoint_path_count 1 -format end
report_checks -path_delay max -through $chain_drivers -to $feet -fields {cap slew}
puts "== done"
