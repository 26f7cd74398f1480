// =============================================================================
// files.f : source list of the evb unit test
// =============================================================================
rtl/erc_pkg.sv
rtl/erc_evb_pkg.sv
rtl/erc_evb_skid.sv
rtl/erc_merge_node.sv
rtl/erc_evb_tree.sv
rtl/erc_evb.sv
dv/unit/evb/tb_evb_env.sv
dv/unit/evb/tb_evb.sv
