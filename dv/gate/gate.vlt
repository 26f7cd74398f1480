// =============================================================================
// gate.vlt : waivers of the gate-level builds
// =============================================================================
`verilator_config

// The netlist of a block keeps no parameters, so the overrides written for
// the RTL find nothing to set.
lint_off -rule PINNOTFOUND -file "*dv/unit/trig/tb_trig_env.sv" -match "Parameter not found*"
lint_off -rule PINNOTFOUND -file "*rtl/erc_matrix.sv" -match "Parameter not found*"
lint_off -rule PINNOTFOUND -file "*dv/tb/tb_top.sv" -match "Parameter not found*"
lint_off -rule PINNOTFOUND -file "*dv/tb/tb_stream_top.sv" -match "Parameter not found*"
