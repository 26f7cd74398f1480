# =============================================================================
# M19_M26_equiv.sby : erc_entry equivalence with mutants M19 and M26
# =============================================================================
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
!awk -F '\t' -v id=M19 -v module=erc_entry -f mutate.awk table.tsv erc_entry.sv > erc_entry_m19.sv
!awk -F '\t' -v id=M26 -v module=erc_entry -f mutate.awk table.tsv erc_entry.sv > erc_entry_m26.sv
read_slang -D SYNTHESIS --top M19_M26_equiv erc_pkg.sv erc_cg_reg.sv erc_entry.sv erc_entry_m19.sv erc_entry_m26.sv M19_M26_equiv.sv
prep -top M19_M26_equiv

[files]
../../rtl/erc_pkg.sv
../../rtl/erc_cg_reg.sv
../../rtl/erc_entry.sv
table.tsv
mutate.awk
M19_M26_equiv.sv
