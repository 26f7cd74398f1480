# =============================================================================
# sort_order.sby : proof task sort_order
# =============================================================================
# erc_sort on the sort_order harness: frames that are not late leave in
# crossing order. Assumes the invariants that sort_output, sort_sorter,
# sort_frames and sort_release prove
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SORT_ORDER -D SORT_OUTPUT -D SORT_OUTPUT_PROVED -D SORT_SORTER -D SORT_SORTER_PROVED -D SORT_FRAMES -D SORT_FRAMES_PROVED -D SORT_RELEASE -D SORT_RELEASE_PROVED --top sort_order erc_pkg.sv erc_sort_pkg.sv erc_ram_1r1w.sv erc_tmr_reg.sv erc_sort_bcid.sv erc_sort_free.sv erc_sort_cal.sv erc_sort_group.sv erc_sort_flags.sv erc_sort_frame.sv erc_sort.sv sort_order.sv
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
