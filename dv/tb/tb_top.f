// =============================================================================
// tb_top.f : source list of the top-level testbench
// =============================================================================
-f rtl/erc_trig.f
dv/tb/tb_link_pkg.sv
dv/tb/tb_event_pkg.sv
dv/tb/tb_check_pkg.sv
dv/tb/tb_cmd_pkg.sv
dv/tb/tb_pll.sv
dv/tb/tb_stim_player.sv
dv/tb/tb_front_end.sv
dv/tb/tb_cmd_cdr.sv
dv/tb/tb_targets_cover.sv
dv/tb/tb_top.sv
