// =============================================================================
// files.f : source list of the cmd unit test
// =============================================================================
rtl/erc_pkg.sv
rtl/erc_cmd_pkg.sv
rtl/erc_cmd_sym.sv
rtl/erc_cmd_align.sv
rtl/erc_cmd_frame.sv
rtl/erc_cmd.sv
dv/unit/cmd/tb_cmd.sv
