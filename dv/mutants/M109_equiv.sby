# =============================================================================
# M109_equiv.sby : erc_trig_bcid target register against mutant M109
# =============================================================================
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
!awk -F '\t' -v id=M109 -v module=erc_trig_bcid -f mutate.awk table.tsv erc_trig_bcid.sv > erc_trig_bcid_m109.sv
read_slang -D SYNTHESIS --top M109_equiv erc_pkg.sv erc_ram_fakeregfile_128x64.sv erc_ram_1r1w.sv erc_trig_bcid_m109.sv M109_equiv.sv
prep -top M109_equiv

[files]
../../rtl/erc_pkg.sv
../../rtl/erc_ram_fakeregfile_128x64.sv
../../rtl/erc_ram_1r1w.sv
../../rtl/erc_trig_bcid.sv
table.tsv
mutate.awk
M109_equiv.sv
