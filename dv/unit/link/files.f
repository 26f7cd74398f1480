// =============================================================================
// files.f : source list of the link unit test
// =============================================================================
rtl/erc_pkg.sv
rtl/erc_link_pack.sv
rtl/erc_link_lane.sv
rtl/erc_link.sv
dv/unit/link/tb_link.sv
