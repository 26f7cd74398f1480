# =============================================================================
# erc_eoc.sdc : clock of one end-of-column buffer synthesized alone (ps)
# =============================================================================

create_clock -name clk_per -period 2500 [get_ports i_clk]
