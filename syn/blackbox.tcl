# =============================================================================
# blackbox.tcl : strip parameters from black box unit cells
# =============================================================================

# The front end keeps the parameters of each black box instance on its cell,
# and the netlist reader of the timing step cannot parse them. Each black box
# unit is synthesized once, so its cells carry none.
foreach unit $::env(SYNTH_BLACKBOXES) {
  set dump [tee -q -s result.string dump t:$unit]
  set names {}
  foreach line [split $dump "\n"] {
    if {[regexp {^\s*parameter \\(\S+)} $line -> name] && [lsearch -exact $names $name] < 0} {
      lappend names $name
    }
  }
  foreach name $names {
    setparam -unset $name t:$unit
  }
}

# The size rule that flattens small modules needs a cost on every black box,
# and a black box stays a cell of its parent whatever the cost.
foreach unit $::env(SYNTH_BLACKBOXES) {
  setattr -mod -set gate_cost_equivalent 1 =$unit
}
