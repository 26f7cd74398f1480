# =============================================================================
# M143_equiv.sby : erc_link_pack equivalence with mutant M143
# =============================================================================
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
!awk -F '\t' -v id=M143 -v module=erc_link_pack -f mutate.awk table.tsv erc_link_pack.sv > erc_link_pack_m143.sv
read_slang -D SYNTHESIS --top M143_equiv erc_pkg.sv erc_link_pack.sv erc_link_pack_m143.sv M143_equiv.sv
prep -top M143_equiv
memory_map

[files]
../../rtl/erc_pkg.sv
../../rtl/erc_link_pack.sv
table.tsv
mutate.awk
M143_equiv.sv
