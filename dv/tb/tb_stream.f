// =============================================================================
// tb_stream.f : source list of the STREAM top-level testbench
// =============================================================================
-f rtl/erc_stream.f
dv/tb/tb_link_pkg.sv
dv/tb/tb_event_pkg.sv
dv/tb/tb_check_pkg.sv
dv/tb/tb_cmd_pkg.sv
dv/tb/tb_frame_pkg.sv
dv/tb/tb_pll.sv
dv/tb/tb_stim_player.sv
dv/tb/tb_front_end.sv
dv/tb/tb_cmd_cdr.sv
dv/tb/tb_stream_top.sv
