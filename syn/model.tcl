# =============================================================================
# model.tcl : timing model of a unit and its netlist port paths
# =============================================================================

foreach lib $::env(ERC_LIBS) {
  read_liberty $lib
}
read_verilog $::env(ERC_NETLIST)
link_design $::env(ERC_UNIT)
read_sdc $::env(ERC_SDC)

set unit   $::env(ERC_UNIT)
set corner $::env(ERC_CORNER)
write_timing_model -library_name ${unit}_$corner -cell_name $unit $::env(ERC_MODEL)
puts "== model of $unit at $corner written"

# -----------------------------------------------------------------------------
# Paths inside the unit
# -----------------------------------------------------------------------------
# The model keeps only the port arcs, so the flop-to-flop paths of the unit
# are timed here, at the corner of the model.
set clock  [lindex [all_clocks] 0]
set flops  [all_registers -data_pins]
set clocks [all_registers -clock_pins]
source [file join [file dirname [info script]] paths.tcl]
foreach kind {max min} {
  worst "inside $kind" [find_timing_paths -path_delay $kind -from $clocks -to $flops]
}

# -----------------------------------------------------------------------------
# Port paths the model must carry
# -----------------------------------------------------------------------------
# Every port gets a zero delay on the unit clock, so each path from a port
# into a flop, from a flop to a port and from port to port is constrained
# and found. One line per port is written for syn/model_check.py. The paths
# do not change with the corner, so they are found once.
if {$::env(ERC_EXPECT) eq ""} {
  puts "== done"
  exit
}
set_input_delay 0 -clock $clock [all_inputs -no_clocks]
set_output_delay 0 -clock $clock [all_outputs]
set outputs [all_outputs]
set expect [open $::env(ERC_EXPECT) w]
foreach port [all_inputs -no_clocks] {
  set name [get_full_name $port]
  if {[llength [find_timing_paths -path_delay max -from $port -to $flops]] > 0} {
    puts $expect "check $name"
  }
  set ends {}
  foreach path [find_timing_paths -path_delay max -from $port -to $outputs \
    -group_path_count 1000000 -endpoint_path_count 1] {
    lappend ends [get_full_name [get_property $path endpoint]]
  }
  if {[llength $ends] > 0} {
    puts $expect "through $name [join [lsort -unique $ends] " "]"
  }
}
foreach path [find_timing_paths -path_delay max -from $clocks -to $outputs \
  -group_path_count 1000000 -endpoint_path_count 1] {
  puts $expect "launch [get_full_name [get_property $path endpoint]]"
}
close $expect
puts "== done"
