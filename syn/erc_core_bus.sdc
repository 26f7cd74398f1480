# =============================================================================
# erc_core_bus.sdc : clock of one DC bus slice synthesized alone (ps)
# =============================================================================

create_clock -name clk_bx -period 25000 [get_ports i_clk]
