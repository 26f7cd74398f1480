# =============================================================================
# pnr.sdc : block clock and port delays for layout (ps)
# =============================================================================

set per_period 2500
set bx_period  [expr {10 * $per_period}]

# Clock of the block
if {$::env(DESIGN_NAME) in {erc_core erc_region erc_pool}} {
  set clock_name   clk_bx
  set clock_period $bx_period
} else {
  set clock_name   clk_per
  set clock_period $per_period
}
create_clock -name $clock_name -period $clock_period [get_ports i_clk]

# Ports
# Every input, reset included, comes from a flop of the same clock outside
# the block, and every output goes to one.
set inputs [all_inputs -no_clocks]
set_input_delay  -clock $clock_name -max [expr {0.40 * $clock_period}] $inputs
set_input_delay  -clock $clock_name -min [expr {0.05 * $clock_period}] $inputs
set_output_delay -clock $clock_name -max [expr {0.40 * $clock_period}] [all_outputs]
set_output_delay -clock $clock_name -min [expr {0.05 * $clock_period}] [all_outputs]
