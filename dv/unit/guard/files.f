// =============================================================================
// files.f : source list of the guard unit test
// =============================================================================
rtl/erc_pkg.sv
rtl/erc_cg_reg.sv
rtl/erc_guard_sum.sv
rtl/erc_guard_flag.sv
rtl/erc_guard_err.sv
rtl/erc_guard.sv
dv/unit/guard/tb_guard.sv
