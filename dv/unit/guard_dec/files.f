// =============================================================================
// files.f : source list of the guard decision unit test
// =============================================================================
rtl/erc_pkg.sv
rtl/erc_guard_dec.sv
dv/unit/guard_dec/tb_guard_dec.sv
