# =============================================================================
# region_contract.sby : proof task region_contract
# =============================================================================
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL --top region_contract erc_pkg.sv erc_cg_reg.sv erc_entry.sv erc_region.sv region_rules.sv bcast_rules.sv region_contract.sv
prep -top region_contract

[files]
../../rtl/erc_pkg.sv
../../rtl/erc_cg_reg.sv
../../rtl/erc_entry.sv
../../rtl/erc_region.sv
region_rules.sv
bcast_rules.sv
region_contract.sv
