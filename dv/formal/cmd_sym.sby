# =============================================================================
# cmd_sym.sby : proof task cmd_sym
# =============================================================================
# Combinational map of erc_cmd_sym: the property holds for every input, proved by k-induction.
[tasks]
prove

[options]
mode prove

[engines]
smtbmc bitwuzla

[script]
read_slang --top cmd_sym_flip erc_pkg.sv erc_cmd_pkg.sv erc_cmd_sym.sv cmd_sym_flip.sv
prep -top cmd_sym_flip

[files]
../../rtl/erc_pkg.sv
../../rtl/erc_cmd_pkg.sv
../../rtl/erc_cmd_sym.sv
cmd_sym_flip.sv
