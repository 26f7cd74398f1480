# =============================================================================
# M151_equiv.sby : erc_link equivalence with mutant M151
# =============================================================================
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
!awk -F '\t' -v id=M151 -v module=erc_link -f mutate.awk table.tsv erc_link.sv > erc_link_m151.sv
read_slang -D SYNTHESIS --top M151_equiv erc_pkg.sv erc_link_pack.sv erc_link_lane.sv erc_link.sv erc_link_m151.sv M151_equiv.sv
prep -top M151_equiv
memory_map

[files]
../../rtl/erc_pkg.sv
../../rtl/erc_link_pack.sv
../../rtl/erc_link_lane.sv
../../rtl/erc_link.sv
table.tsv
mutate.awk
M151_equiv.sv
