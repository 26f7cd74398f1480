# =============================================================================
# M40_M42_equiv.sby : erc_sort_flags equivalence with mutants M40 and M42
# =============================================================================
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
!awk -F '\t' -v id=M40 -v module=erc_sort_flags -f mutate.awk table.tsv erc_sort_flags.sv > erc_sort_flags_m40.sv
!awk -F '\t' -v id=M42 -v module=erc_sort_flags -f mutate.awk table.tsv erc_sort_flags.sv > erc_sort_flags_m42.sv
read_slang -D SYNTHESIS --top M40_M42_equiv erc_pkg.sv erc_sort_flags.sv erc_sort_flags_m40.sv erc_sort_flags_m42.sv M40_M42_equiv.sv
prep -top M40_M42_equiv

[files]
../../rtl/erc_pkg.sv
../../rtl/erc_sort_flags.sv
table.tsv
mutate.awk
M40_M42_equiv.sv
