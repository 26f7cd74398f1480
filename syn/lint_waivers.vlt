`verilator_config
// =============================================================================
// lint_waivers.vlt : Verilator lint waivers with reasons
// =============================================================================
// The package holds the whole register map and geometry. A build uses only
// part of it, so unused package parameters are expected.
lint_off -rule UNUSEDPARAM -file "*/erc_pkg.sv"
