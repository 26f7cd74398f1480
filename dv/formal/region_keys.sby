# =============================================================================
# region_keys.sby : proof task region_keys
# =============================================================================
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DREGION_KEYS --top region_harness erc_pkg.sv erc_cg_reg.sv erc_entry.sv erc_region.sv erc_pool.sv region_harness.sv
prep -top region_harness

[files]
../../rtl/erc_pkg.sv
../../rtl/erc_cg_reg.sv
../../rtl/erc_entry.sv
../../rtl/erc_region.sv
../../rtl/erc_pool.sv
region_harness.sv
