# =============================================================================
# pnr_report.tcl : layout figures of one block as a table
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl

# A layout stopped early is reported from its last finished stage, with
# parasitics estimated from the routing guides or from placement.
if {[info exists ::env(PNR_STAGE)] && $::env(PNR_STAGE) ne ""} {
  set stage $::env(PNR_STAGE)
} else {
  set stage 6_final
}
load_design $stage.odb $stage.sdc

# The extracted parasitics are read as the flow's final report reads them,
# for every corner. A set read with -name is kept apart and not used for
# timing.
if {$stage eq "6_final"} {
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set parasitics "extracted"
} elseif {[string match {5_*} $stage]} {
  estimate_parasitics -global_routing
  set parasitics "global routing estimate"
} else {
  estimate_parasitics -placement
  set parasitics "placement estimate"
}
if {![string match {[0-3]_*} $stage]} {
  set_propagated_clock [all_clocks]
}

set failures {}

proc row {item figure} {
  puts [format "| %-40s | %-52s |" $item $figure]
}

proc check {condition text} {
  upvar failures failures
  if {!$condition} {
    lappend failures $text
  }
}

puts "|------------------------------------------|------------------------------------------------------|"
row "Block" "$::env(DESIGN_NAME), stage $stage, $parasitics"
if {[info exists ::env(VERILOG_TOP_PARAMS)] && $::env(VERILOG_TOP_PARAMS) ne ""} {
  row "Parameters" $::env(VERILOG_TOP_PARAMS)
} else {
  row "Parameters" "defaults of the RTL"
}

# -----------------------------------------------------------------------------
# Parasitics of the routed block
# -----------------------------------------------------------------------------
# A driver without parasitics fails the check unless its net has no load:
# unused inputs, unused macro outputs and the dummy loads of the clock tree.
proc load_count {name} {
  if {[get_ports -quiet $name] ne ""} {
    set net [get_nets -quiet $name]
    set own 0
  } elseif {[get_pins -quiet $name] ne ""} {
    set net [get_nets -quiet -of_objects [get_pins $name]]
    set own 1
  } else {
    error "driver '$name' of the annotation report is neither a port nor a pin"
  }
  if {$net eq "" || $net eq "NULL"} {
    return 0
  }
  return [expr {[llength [get_pins -quiet -of_objects $net]] - $own}]
}

if {$stage eq "6_final"} {
  sta::redirect_string_begin
  report_parasitic_annotation -report_unannotated
  set text [sta::redirect_string_end]
  if {![regexp {Found ([0-9]+) unannotated drivers} $text -> missing]
      || ![regexp {Found ([0-9]+) partially unannotated drivers} $text -> partial]} {
    error "no annotation count in the parasitics report"
  }
  set listed 0
  set loaded 0
  set section ""
  foreach line [split $text "\n"] {
    set name [string trim $line]
    if {[regexp {^Found [0-9]+ (partially )?unannotated drivers} $name -> part]} {
      set section [expr {$part eq "" ? "none" : "part"}]
      continue
    }
    if {$name eq "" || $section eq ""} {
      continue
    }
    incr listed
    if {[load_count $name] > 0} {
      incr loaded
    }
  }
  if {$listed != $missing + $partial} {
    error "annotation report lists $listed drivers for a count of [expr {$missing + $partial}]"
  }
  row "Drivers without parasitics" "$missing, of which $loaded drive a load, and $partial in part"
  check [expr {$loaded == 0 && $partial == 0}] \
    "$loaded loaded drivers without parasitics and $partial in part"
}

# -----------------------------------------------------------------------------
# Slack per clock and corner
# -----------------------------------------------------------------------------
foreach clock [all_clocks] {
  set name [get_name $clock]
  foreach {kind corner label} {max WC setup max BC setup min BC hold min WC hold} {
    set paths [find_timing_paths -path_delay $kind -corner $corner -to $clock -group_path_count 1]
    if {[llength $paths] == 0} {
      error "no $label path to clock $name at corner $corner"
    }
    set path [lindex $paths 0]
    set slack [get_property $path slack]
    if {![string is double -strict $slack]} {
      error "slack '$slack' of the $label path to clock $name at corner $corner is not a number"
    }
    row "$label slack $name $corner (ps)" [format "%.1f" $slack]
    check [expr {$slack >= 0}] "$label slack of $name at $corner is $slack ps"
  }
}

# -----------------------------------------------------------------------------
# Cells, area and macros
# -----------------------------------------------------------------------------
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master getType] ni {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST}} {
    incr cells
  } else {
    continue
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set die [$block getDieArea]

row "Standard cells" $cells
row "Macros" $macros
if {[info exists ::env(PNR_MACRO_COUNT)] && $::env(PNR_MACRO_COUNT) ne ""} {
  check [expr {$macros == $::env(PNR_MACRO_COUNT)}] "$macros macros for $::env(PNR_MACRO_COUNT)"
}
row "Cell area, macros included (um2)" [format "%.1f" $area]

# Before the floorplan the block has no die and no core
if {$core_area > 0} {
  row "Die (um)" [format "%.2f x %.2f" [expr {double([$die dx]) / $dbu}] [expr {double([$die dy]) / $dbu}]]
  row "Utilisation of the core (%)" [format "%.1f" [expr {100.0 * $area / $core_area}]]
} else {
  row "Die and utilisation" "no core area"
  lappend failures "no core area"
}

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------
if {[string match {[5-6]_*} $stage] && $stage ne "5_1_grt"} {
  set open_nets 0
  foreach net [$block getNets] {
    if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
      continue
    }
    if {[$net getITermCount] + [$net getBTermCount] > 1 && [$net getWire] eq "NULL"} {
      incr open_nets
    }
  }
  row "Nets without routing" $open_nets
  check [expr {$open_nets == 0}] "$open_nets nets without routing"

  # Detailed routing logs its violation count after every pass, and the last
  # one stands. Its report file lists the violations left after that pass.
  set log [open $::env(LOG_DIR)/5_2_route.log]
  set violations ""
  foreach line [split [read $log] "\n"] {
    regexp {Number of violations = ([0-9]+)} $line -> violations
  }
  close $log
  if {$violations eq ""} {
    error "no violation count in 5_2_route.log"
  }
  set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
  if {![file exists $drc_file]} {
    error "no router DRC report $drc_file"
  }
  set drc [open $drc_file]
  set listed [regexp -all -line {^violation type:} [read $drc]]
  close $drc
  if {$listed != $violations} {
    error "5_2_route.log counts $violations violations and 5_route_drc.rpt lists $listed"
  }
  row "Router DRC violations" $violations
  check [expr {$violations == 0}] "$violations router DRC violations"
} else {
  row "Routing" "not reached"
  lappend failures "routing not reached"
}

# -----------------------------------------------------------------------------
# Power
# -----------------------------------------------------------------------------
# Activity is the tool's default, because no switching file is read.
foreach corner {WC BC} {
  sta::redirect_string_begin
  report_power -corner $corner
  set text [sta::redirect_string_end]
  set total ""
  foreach line [split $text "\n"] {
    regexp {^Total\s+\S+\s+\S+\s+\S+\s+(\S+)} $line -> total
  }
  if {![string is double -strict $total]} {
    error "no total in the power report at corner $corner"
  }
  row "Power $corner, default activity (mW)" [format "%.3f" [expr {1000.0 * $total}]]
}

puts "|------------------------------------------|------------------------------------------------------|"
if {[llength $failures] == 0} {
  puts "PASS pnr $::env(DESIGN_NAME)"
} else {
  foreach failure $failures {
    puts "FAIL pnr $::env(DESIGN_NAME): $failure"
  }
}
