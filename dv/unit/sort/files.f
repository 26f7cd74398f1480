// =============================================================================
// files.f : source list of the sort unit test
// =============================================================================
rtl/erc_pkg.sv
rtl/erc_sort_pkg.sv
rtl/erc_ram_fakeregfile_128x64.sv
rtl/erc_ram_1r1w.sv
rtl/erc_tmr_reg.sv
rtl/erc_sort_bcid.sv
rtl/erc_sort_free.sv
rtl/erc_sort_cal.sv
rtl/erc_sort_group.sv
rtl/erc_sort_flags.sv
rtl/erc_sort_frame.sv
rtl/erc_sort.sv
dv/unit/sort/tb_sort.sv
