# =============================================================================
# region_reads.sby : proof task region_reads
# =============================================================================
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DREGION_READS --top region_harness erc_pkg.sv erc_cg_reg.sv erc_entry.sv erc_region.sv erc_pool.sv region_harness.sv
prep -top region_harness

[files]
../../rtl/erc_pkg.sv
../../rtl/erc_cg_reg.sv
../../rtl/erc_entry.sv
../../rtl/erc_region.sv
../../rtl/erc_pool.sv
region_harness.sv
