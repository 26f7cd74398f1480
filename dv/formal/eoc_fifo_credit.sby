# =============================================================================
# eoc_fifo_credit.sby : proof task eoc_fifo_credit
# =============================================================================
# k-induction over the harness invariants at the product depth
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top eoc_fifo_credit erc_pkg.sv erc_ram_1r1w.sv erc_eoc_buf.sv erc_eoc_fifo.sv foot_credit.sv eoc_fifo_credit.sv
prep -top eoc_fifo_credit
memory_map

[files]
../../rtl/erc_pkg.sv
../../rtl/erc_ram_1r1w.sv
../../rtl/erc_eoc_buf.sv
../../rtl/erc_eoc_fifo.sv
foot_credit.sv
eoc_fifo_credit.sv
