# =============================================================================
# report.tcl : setup and hold summary of a synthesized netlist
# =============================================================================

foreach lib $::env(ERC_LIBS) {
  read_liberty $lib
}
read_verilog $::env(ERC_NETLIST)
link_design erc_top
read_sdc $::env(ERC_SDC)

# Clocks are ideal before placement
puts "== corner $::env(ERC_CORNER)"
foreach clk {clk_per clk_bx} {
  foreach kind {max min} {
    set paths [find_timing_paths -path_delay $kind -group_path_count 1 \
      -to [all_registers -clock $clk -data_pins]]
    if {[llength $paths] == 0} {
      puts "== $kind $clk no path"
    } else {
      puts [format "== %s %s slack %.1f ps" $kind $clk [get_property [lindex $paths 0] slack]]
    }
  }
}
report_checks -path_delay max -group_path_count 5 -format end
report_checks -path_delay max
report_checks -path_delay min
