# =============================================================================
# erc_matrix.sdc : clock of the core column synthesized alone (ps)
# =============================================================================

create_clock -name clk_bx -period 25000 [get_ports i_clk]
