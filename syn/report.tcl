# =============================================================================
# report.tcl : timing summary and clock crossings of the netlist
# =============================================================================

# A caller that has linked the design itself sets erc_linked
if {![info exists erc_linked]} {
  foreach lib $::env(ERC_LIBS) {
    read_liberty $lib
  }
  foreach netlist $::env(ERC_NETLIST) {
    read_verilog $netlist
  }
  link_design $::env(ERC_TOP)
  read_sdc $::env(ERC_SDC)
}

# -----------------------------------------------------------------------------
# Worst slack per clock
# -----------------------------------------------------------------------------
# Clocks are ideal before placement. Each capture clock is given with every
# launch, and with its own clock alone.
set clocks {}
foreach clk {clk_per clk_bx} {
  if {[llength [get_clocks -quiet $clk]] > 0} {
    lappend clocks $clk
  }
}
puts "== corner $::env(ERC_CORNER)"
foreach clk $clocks {
  foreach kind {max min} {
    foreach from [list all $clk] {
      if {$from eq "all"} {
        set paths [find_timing_paths -path_delay $kind -group_path_count 1 \
          -to [all_registers -clock $clk -data_pins]]
      } else {
        set paths [find_timing_paths -path_delay $kind -group_path_count 1 \
          -from [get_clocks $from] -to [all_registers -clock $clk -data_pins]]
      }
      if {[llength $paths] == 0} {
        puts "== $kind $clk from $from: no path"
      } else {
        set path [lindex $paths 0]
        puts [format "== %s %s from %s: slack %.1f ps, %s to %s" $kind $clk $from \
          [get_property $path slack] [get_full_name [get_property $path startpoint]] \
          [get_full_name [get_property $path endpoint]]]
      }
    }
  }
}

# The synchronized resets are synchronous, so their unbuffered fan-out is on
# data pins and dominates the setup figures before placement. The worst path
# that starts at any other flop is given as well.
foreach clk $clocks {
  set starts {}
  foreach reg [all_registers -clock $clk] {
    if {![string match *u_rst_* [get_full_name $reg]]} {
      lappend starts $reg
    }
  }
  set paths [find_timing_paths -path_delay max -group_path_count 1 -from $starts \
    -to [all_registers -clock $clk -data_pins]]
  if {[llength $paths] == 0} {
    puts "== max $clk from $clk without the resets: no path"
  } else {
    set path [lindex $paths 0]
    puts [format "== max %s from %s without the resets: slack %.1f ps, %s to %s" $clk $clk \
      [get_property $path slack] [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]]]
  }
  report_checks -path_delay max -from $starts -to [all_registers -clock $clk -data_pins] \
    -group_path_count 10 -format end
}

# -----------------------------------------------------------------------------
# Clock crossings
# -----------------------------------------------------------------------------
# Every register-to-register path between the clocks must run from one flop
# straight into one flop. The worst path to each endpoint is listed with the
# library cells between its start and end. A single cell is usually the
# synchronous reset or enable of the capture flop, so paths are counted with
# none, one and more cells between.
proc path_between {path} {
  set names {}
  set types {}
  foreach point [get_property $path points] {
    set pin [get_property $point pin]
    if {[get_property $pin is_port]} {
      continue
    }
    set inst [$pin instance]
    set name [get_full_name $inst]
    if {[lsearch -exact $names $name] < 0} {
      lappend names $name
      lappend types [get_name [$inst liberty_cell]]
    }
  }
  return [lrange $types 1 end-1]
}

set crossings {}
if {[llength $clocks] == 2} {
  set crossings {clk_per clk_bx clk_bx clk_per}
}
foreach {from to} $crossings {
  set paths [find_timing_paths -path_delay max -from [get_clocks $from] \
    -to [all_registers -clock $to -data_pins] \
    -group_path_count 1000000 -endpoint_path_count 1 -unique_paths_to_endpoint]
  set direct 0
  set single 0
  set logic 0
  set worst ""
  puts "-- crossing $from to $to"
  foreach path $paths {
    set start [get_full_name [get_property $path startpoint]]
    set end [get_full_name [get_property $path endpoint]]
    set slack [get_property $path slack]
    set between [path_between $path]
    set count [llength $between]
    if {$count == 0} {
      incr direct
    } elseif {$count == 1} {
      incr single
    } else {
      incr logic
    }
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
    if {$count > 3} {
      set between "[lrange $between 0 2] ..."
    }
    puts [format "   %-60s -> %-60s %8.1f ps  %d: %s" $start $end $slack $count $between]
  }
  if {$worst eq ""} {
    puts "== crossing $from to $to: no path"
  } else {
    puts [format "== crossing %s to %s: %d paths, %d with no cell between, %d with one, %d with more, worst slack %.1f ps" \
      $from $to [llength $paths] $direct $single $logic $worst]
  }
}

# -----------------------------------------------------------------------------
# Worst paths
# -----------------------------------------------------------------------------
report_checks -path_delay max -group_path_count 5 -format end
report_checks -path_delay max
report_checks -path_delay min
if {![info exists erc_linked]} {
  puts "== done"
}
