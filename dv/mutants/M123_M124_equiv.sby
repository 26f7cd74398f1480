# =============================================================================
# M123_M124_equiv.sby : erc_cmd_align equivalence with mutants M123 and M124
# =============================================================================
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
# The concurrent assertions of erc_cmd_align are left out of every copy,
# because read_slang does not take their sequences.
!awk '/^  \/\/ Assertions$/ { skip = 1 } /^endmodule/ { skip = 0 } !skip' erc_cmd_align.sv > erc_cmd_align_logic.sv
!awk -F '\t' -v id=M123 -v module=erc_cmd_align -f mutate.awk table.tsv erc_cmd_align_logic.sv > erc_cmd_align_m123.sv
!awk -F '\t' -v id=M124 -v module=erc_cmd_align -f mutate.awk table.tsv erc_cmd_align_logic.sv > erc_cmd_align_m124.sv
read_slang -D SYNTHESIS --top M123_M124_equiv erc_cmd_pkg.sv erc_cmd_align_logic.sv erc_cmd_align_m123.sv erc_cmd_align_m124.sv M123_M124_equiv.sv
prep -top M123_M124_equiv
memory_map

[files]
../../rtl/erc_cmd_pkg.sv
../../rtl/erc_cmd_align.sv
table.tsv
mutate.awk
M123_M124_equiv.sv
