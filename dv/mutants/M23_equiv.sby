# =============================================================================
# M23_equiv.sby : erc_enc equivalence with mutant M23
# =============================================================================
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
!awk -F '\t' -v id=M23 -v module=erc_enc -f mutate.awk table.tsv erc_enc.sv > erc_enc_m23.sv
read_slang -D SYNTHESIS --top M23_equiv erc_pkg.sv erc_enc_pkg.sv erc_evb_skid.sv erc_enc_pack.sv erc_enc.sv erc_enc_m23.sv M23_equiv.sv
prep -top M23_equiv
memory_map

[files]
../../rtl/erc_pkg.sv
../../rtl/erc_enc_pkg.sv
../../rtl/erc_evb_skid.sv
../../rtl/erc_enc_pack.sv
../../rtl/erc_enc.sv
table.tsv
mutate.awk
M23_equiv.sv
