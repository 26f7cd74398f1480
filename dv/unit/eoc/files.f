// =============================================================================
// files.f : source list of the eoc unit test
// =============================================================================
rtl/erc_pkg.sv
rtl/erc_ram_1r1w.sv
rtl/erc_eoc_buf.sv
rtl/erc_eoc_trig.sv
rtl/erc_eoc_fifo.sv
rtl/erc_eoc.sv
dv/unit/dcol/tb_bx_clocks.sv
dv/unit/eoc/tb_eoc.sv
