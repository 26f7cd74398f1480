// =============================================================================
// files.f : source list of the cfg unit test
// =============================================================================
rtl/erc_pkg.sv
rtl/erc_tmr_reg.sv
rtl/erc_cfg.sv
dv/unit/cfg/tb_cfg.sv
