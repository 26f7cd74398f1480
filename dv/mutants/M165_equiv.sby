# =============================================================================
# M165_equiv.sby : erc_sort stall flag against mutant M165
# =============================================================================
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
!awk -F '\t' -v id=M165 -v module=erc_sort -f mutate.awk table.tsv erc_sort.sv > erc_sort_m165.sv
read_slang -D SYNTHESIS --top M165_equiv erc_pkg.sv erc_sort_pkg.sv erc_ram_fakeregfile_128x64.sv erc_ram_1r1w.sv erc_tmr_reg.sv erc_sort_bcid.sv erc_sort_free.sv erc_sort_cal.sv erc_sort_group.sv erc_sort_flags.sv erc_sort_frame.sv erc_sort_m165.sv M165_equiv.sv
prep -top M165_equiv

[files]
../../rtl/erc_pkg.sv
../../rtl/erc_sort_pkg.sv
../../rtl/erc_ram_fakeregfile_128x64.sv
../../rtl/erc_ram_1r1w.sv
../../rtl/erc_tmr_reg.sv
../../rtl/erc_sort_bcid.sv
../../rtl/erc_sort_free.sv
../../rtl/erc_sort_cal.sv
../../rtl/erc_sort_group.sv
../../rtl/erc_sort_flags.sv
../../rtl/erc_sort_frame.sv
../../rtl/erc_sort.sv
table.tsv
mutate.awk
M165_equiv.sv
