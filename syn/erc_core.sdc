# =============================================================================
# erc_core.sdc : clock of one matrix core synthesized alone (ps)
# =============================================================================

create_clock -name clk_bx -period 25000 [get_ports i_clk]
