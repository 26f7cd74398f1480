# =============================================================================
# erc_sort_timing.tcl : worst slack and named paths of erc_sort alone
# =============================================================================

foreach lib $::env(ERC_LIBS) {
  read_liberty $lib
}
read_verilog $::env(ERC_NETLIST)
link_design erc_sort
read_sdc $::env(ERC_SDC)

source [file join [file dirname [info script]] paths.tcl]

# -----------------------------------------------------------------------------
# Whole unit
# -----------------------------------------------------------------------------
# Clocks are ideal and resets unbuffered before placement, so only register
# data pins and output ports are timed.
set kind [expr {$::env(ERC_CORNER) eq "BC" ? "min" : "max"}]
set data_pins [all_registers -data_pins]
puts "== corner $::env(ERC_CORNER), $kind"
worst "registers" [find_timing_paths -path_delay $kind -to $data_pins]
worst "register to register" [find_timing_paths -path_delay $kind -from [all_registers] \
  -to $data_pins]
worst "outputs" [find_timing_paths -path_delay $kind -to [all_outputs]]

# -----------------------------------------------------------------------------
# Named paths
# -----------------------------------------------------------------------------
# Cells are matched by the register names of the RTL, which the flattened
# netlist keeps.
proc cells_like {pattern} {
  return [get_cells -hierarchical $pattern]
}

worst "pick from i_valid" [find_timing_paths -path_delay $kind -from [get_ports i_valid*]]
worst "classification" [find_timing_paths -path_delay $kind -from [cells_like *in_item_r*]]
worst "list walk" [find_timing_paths -path_delay $kind -from [cells_like *u_next*]]
worst "matrix reset flags" [find_timing_paths -path_delay $kind -to [cells_like *hist_r*]]

report_checks -path_delay $kind -group_path_count 8 -format end
report_checks -path_delay $kind
