rtl/erc_pkg.sv
rtl/erc_cfg.sv
dv/unit/cfg/tb_cfg.sv
