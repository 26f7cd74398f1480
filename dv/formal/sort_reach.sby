# =============================================================================
# sort_reach.sby : cover task sort_reach
# =============================================================================
# The sort_order harness within its bound reaches frames in order, late
# frames, age drops, both input stalls and a frame of two groups
[options]
mode cover
depth 15

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SORT_COVER --top sort_order erc_pkg.sv erc_sort_pkg.sv erc_ram_1r1w.sv erc_tmr_reg.sv erc_sort_bcid.sv erc_sort_free.sv erc_sort_cal.sv erc_sort_group.sv erc_sort_flags.sv erc_sort_frame.sv erc_sort.sv sort_order.sv
prep -top sort_order

[files]
../../rtl/erc_pkg.sv
../../rtl/erc_sort_pkg.sv
../../rtl/erc_ram_1r1w.sv
../../rtl/erc_tmr_reg.sv
../../rtl/erc_sort_bcid.sv
../../rtl/erc_sort_free.sv
../../rtl/erc_sort_cal.sv
../../rtl/erc_sort_group.sv
../../rtl/erc_sort_flags.sv
../../rtl/erc_sort_frame.sv
../../rtl/erc_sort.sv
sort_order.sv
