# =============================================================================
# M174_equiv.sby : erc_trig_bcid walk target against mutant M174
# =============================================================================
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
!awk -F '\t' -v id=M174 -v module=erc_trig_bcid -f mutate.awk table.tsv erc_trig_bcid.sv > erc_trig_bcid_m174.sv
read_slang -D SYNTHESIS --top M174_equiv erc_pkg.sv erc_tmr_reg.sv erc_ram_fakeregfile_128x64.sv erc_ram_1r1w.sv erc_trig_bcid_m174.sv M174_equiv.sv
prep -top M174_equiv

[files]
../../rtl/erc_pkg.sv
../../rtl/erc_tmr_reg.sv
../../rtl/erc_ram_fakeregfile_128x64.sv
../../rtl/erc_ram_1r1w.sv
../../rtl/erc_trig_bcid.sv
table.tsv
mutate.awk
M174_equiv.sv
