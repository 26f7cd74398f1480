// =============================================================================
// files.f : source list of the dcol unit test
// =============================================================================
rtl/erc_pkg.sv
rtl/erc_cg_reg.sv
rtl/erc_ram_1r1w.sv
rtl/erc_entry.sv
rtl/erc_region.sv
rtl/erc_pool.sv
rtl/erc_core.sv
rtl/erc_core_bus.sv
rtl/erc_matrix.sv
rtl/erc_eoc_buf.sv
rtl/erc_eoc_trig.sv
rtl/erc_eoc_fifo.sv
rtl/erc_eoc.sv
dv/unit/dcol/tb_bx_clocks.sv
dv/unit/dcol/tb_dcol.sv
