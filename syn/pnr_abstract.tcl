# =============================================================================
# pnr_abstract.tcl : LEF and timing models of a routed unit
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl

load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

# The models carry the insertion delay of the unit's own clock tree
set_clock_latency -source 0 [all_clocks]

# Each corner gets a library of its own name, so that the core can read the
# models of both corners.
set name $::env(DESIGN_NAME)
foreach corner $::env(CORNERS) {
  write_timing_model -scene $corner -library_name ${name}_$corner \
    $::env(RESULTS_DIR)/${name}_$corner.lib
}

# The flow's abstract bloats every layer that the unit uses into one
# obstruction over the whole unit. The units route a few nets on M6 and M7,
# and the core's power grid must reach their M5 pins through those layers,
# so the LEF keeps the real shapes instead.
write_abstract_lef $::env(RESULTS_DIR)/$name.lef
