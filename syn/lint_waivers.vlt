`verilator_config
// The package holds the whole register map and geometry. A build uses only
// part of it, so unused package parameters are expected.
lint_off -rule UNUSEDPARAM -file "*/erc_pkg.sv"
