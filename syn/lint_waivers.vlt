`verilator_config
// =============================================================================
// lint_waivers.vlt : Verilator lint waivers with reasons
// =============================================================================
// The package holds the whole register map and geometry. A build uses only
// part of it, so unused package parameters are expected.
lint_off -rule UNUSEDPARAM -file "*/erc_pkg.sv"
// The register file model carries the macro's name so that synthesis swaps
// in the liberty view, while its file keeps the RAM wrapper prefix.
lint_off -rule DECLFILENAME -file "*/erc_ram_fakeregfile_128x64.sv"
