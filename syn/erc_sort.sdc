# =============================================================================
# erc_sort.sdc : clock and port delays of erc_sort alone (ps)
# =============================================================================

set per_period 2500

create_clock -name clk_per -period $per_period [get_ports i_clk]

# Neighbours launch and capture on flops, with some logic on their side
set data_inputs  [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay  -clock clk_per -max [expr {0.20 * $per_period}] $data_inputs
set_input_delay  -clock clk_per -min [expr {0.05 * $per_period}] $data_inputs
set_output_delay -clock clk_per -max [expr {0.20 * $per_period}] [all_outputs]
set_output_delay -clock clk_per -min [expr {0.05 * $per_period}] [all_outputs]
