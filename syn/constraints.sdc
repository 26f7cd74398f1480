# =============================================================================
# constraints.sdc : clocks and port delays, ASAP7 (ps)
# =============================================================================

set per_period 2500
set bx_period  [expr {10 * $per_period}]

# Clocks
create_clock -name clk_per -period $per_period [get_ports i_clk_per]
create_generated_clock -name clk_bx -source [get_ports i_clk_per] -divide_by 10 \
  [get_ports i_clk_bx]

# Reset inputs assert asynchronously into synchronizers
set_false_path -from [get_ports {i_rst_per_n i_rst_bx_n}]

# Matrix, fine-time and command inputs, sampled at clk_bx
set bx_inputs [get_ports {i_disc* i_ft* i_cmd*}]
set_input_delay -clock clk_bx -max [expr {0.40 * $bx_period}] $bx_inputs
set_input_delay -clock clk_bx -min [expr {0.05 * $bx_period}] $bx_inputs

# Outputs launched by clk_bx flops
set bx_outputs [get_ports {o_lane* o_cal o_inj*}]
set_output_delay -clock clk_bx -max [expr {0.40 * $bx_period}] $bx_outputs
set_output_delay -clock clk_bx -min [expr {0.05 * $bx_period}] $bx_outputs
