# =============================================================================
# M164_equiv.sby : erc_sort_frame equivalence with mutant M164
# =============================================================================
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
!awk -F '\t' -v id=M164 -v module=erc_sort_frame -f mutate.awk table.tsv erc_sort_frame.sv > erc_sort_frame_m164.sv
read_slang -D SYNTHESIS --top M164_equiv erc_pkg.sv erc_sort_pkg.sv erc_sort_flags.sv erc_sort_frame.sv erc_sort_frame_m164.sv M164_equiv.sv
prep -top M164_equiv
setundef -anyseq

[files]
../../rtl/erc_pkg.sv
../../rtl/erc_sort_pkg.sv
../../rtl/erc_sort_flags.sv
../../rtl/erc_sort_frame.sv
table.tsv
mutate.awk
M164_equiv.sv
