# =============================================================================
# M154_equiv.sby : erc_sort_bcid equivalence with mutant M154
# =============================================================================
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
!awk -F '\t' -v id=M154 -v module=erc_sort_bcid -f mutate.awk table.tsv erc_sort_bcid.sv > erc_sort_bcid_m154.sv
read_slang -D SYNTHESIS --top M154_equiv erc_pkg.sv erc_ram_1r1w.sv erc_tmr_reg.sv erc_sort_bcid.sv erc_sort_bcid_m154.sv M154_equiv.sv
prep -top M154_equiv
memory_map

[files]
../../rtl/erc_pkg.sv
../../rtl/erc_ram_1r1w.sv
../../rtl/erc_tmr_reg.sv
../../rtl/erc_sort_bcid.sv
table.tsv
mutate.awk
M154_equiv.sv
