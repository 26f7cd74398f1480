// =============================================================================
// files.f : source list of the cfg unit test without fine time
// =============================================================================
rtl/erc_pkg.sv
rtl/erc_tmr_reg.sv
rtl/erc_cfg.sv
dv/unit/cfg/tb_cfg.sv
dv/unit/cfg_ft0/tb_cfg_ft0.sv
