// =============================================================================
// files.f : source list of the core hit simulation
// =============================================================================
rtl/erc_pkg.sv
rtl/erc_cg_reg.sv
rtl/erc_entry.sv
rtl/erc_region.sv
rtl/erc_pool.sv
rtl/erc_core.sv
rtl/erc_core_bus.sv
dv/formal/bcast_rules.sv
dv/formal/core_harness.sv
dv/formal/hit_pkg.sv
dv/formal/hit_tracker.sv
dv/formal/core_hits.sv
dv/unit/core_hits/tb_core_hits.sv
