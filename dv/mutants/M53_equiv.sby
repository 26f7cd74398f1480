# =============================================================================
# M53_equiv.sby : region and pool equivalence with mutant M53
# =============================================================================
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
!awk -F '\t' -v id=M53 -v module=erc_pkg -f mutate.awk table.tsv erc_pkg.sv > erc_pkg_m53.sv
!sed -e 's/^module erc_guard_dec$/&_m53/' -e 's/BC_TRIG_RESET/erc_pkg_m53::&/' erc_guard_dec.sv > erc_guard_dec_m53.sv
read_slang -D SYNTHESIS --top M53_equiv erc_pkg.sv erc_pkg_m53.sv erc_cg_reg.sv erc_entry.sv erc_region.sv erc_pool.sv erc_guard_dec.sv erc_guard_dec_m53.sv M53_equiv.sv
prep -top M53_equiv

[files]
../../rtl/erc_pkg.sv
../../rtl/erc_cg_reg.sv
../../rtl/erc_entry.sv
../../rtl/erc_region.sv
../../rtl/erc_pool.sv
../../rtl/erc_guard_dec.sv
table.tsv
mutate.awk
M53_equiv.sv
