# =============================================================================
# dcol_eoc_order_credit.sby : proof task dcol_eoc_order_credit
# =============================================================================
# k-induction over the harness invariants, marker order and credit only
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DORDER_PROOF -G BUFFER=2 --top dcol_eoc erc_pkg.sv erc_ram_1r1w.sv erc_eoc_buf.sv erc_eoc_trig.sv dcol_eoc.sv
prep -top dcol_eoc
memory_map

[files]
../../rtl/erc_pkg.sv
../../rtl/erc_ram_1r1w.sv
../../rtl/erc_eoc_buf.sv
../../rtl/erc_eoc_trig.sv
dcol_eoc.sv
