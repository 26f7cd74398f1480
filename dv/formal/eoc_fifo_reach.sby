# =============================================================================
# eoc_fifo_reach.sby : cover task eoc_fifo_reach
# =============================================================================
# The FIFO of eoc_fifo_credit fills behind a stalled reader
[options]
mode cover
depth 192

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DREACH --top eoc_fifo_credit erc_pkg.sv erc_ram_1r1w.sv erc_eoc_buf.sv erc_eoc_fifo.sv foot_credit.sv eoc_fifo_credit.sv
prep -top eoc_fifo_credit
memory_map

[files]
../../rtl/erc_pkg.sv
../../rtl/erc_ram_1r1w.sv
../../rtl/erc_eoc_buf.sv
../../rtl/erc_eoc_fifo.sv
foot_credit.sv
eoc_fifo_credit.sv
