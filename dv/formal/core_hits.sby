# =============================================================================
# core_hits.sby : proof task core_hits
# =============================================================================
[options]
mode prove
depth 1
timeout 3600

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top core_hits erc_pkg.sv erc_cg_reg.sv erc_entry.sv erc_region.sv erc_pool.sv erc_core.sv erc_core_bus.sv bcast_rules.sv core_harness.sv hit_pkg.sv hit_tracker.sv core_hits.sv
prep -top core_hits

[files]
../../rtl/erc_pkg.sv
../../rtl/erc_cg_reg.sv
../../rtl/erc_entry.sv
../../rtl/erc_region.sv
../../rtl/erc_pool.sv
../../rtl/erc_core.sv
../../rtl/erc_core_bus.sv
bcast_rules.sv
core_harness.sv
hit_pkg.sv
hit_tracker.sv
core_hits.sv
