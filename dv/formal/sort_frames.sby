# =============================================================================
# sort_frames.sby : proof task sort_frames
# =============================================================================
# erc_sort on the sort_order harness: frames are a start item, hit items
# and an end item, a late frame holds one group, and the walk, sorter and
# output buffer agree on the frame in progress
[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SORT_FRAMES --top sort_order erc_pkg.sv erc_sort_pkg.sv erc_ram_1r1w.sv erc_tmr_reg.sv erc_sort_bcid.sv erc_sort_free.sv erc_sort_cal.sv erc_sort_group.sv erc_sort_flags.sv erc_sort_frame.sv erc_sort.sv sort_order.sv
prep -top sort_order
memory_map
opt -fast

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
