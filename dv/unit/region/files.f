// =============================================================================
// files.f : source list of the region unit test
// =============================================================================
rtl/erc_pkg.sv
rtl/erc_cg_reg.sv
rtl/erc_entry.sv
rtl/erc_region.sv
rtl/erc_pool.sv
rtl/erc_core.sv
dv/unit/region/region_model_pkg.sv
dv/unit/region/tb_region.sv
