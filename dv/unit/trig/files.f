// =============================================================================
// files.f : source list of the trig unit test
// =============================================================================
rtl/erc_pkg.sv
rtl/erc_tmr_reg.sv
rtl/erc_ram_1r1w.sv
rtl/erc_ram_fakeregfile_128x64.sv
rtl/erc_trig_evq.sv
rtl/erc_trig_dec.sv
rtl/erc_trig_sweep.sv
rtl/erc_trig_bcid.sv
rtl/erc_trig_slip.sv
rtl/erc_trig.sv
dv/unit/trig/tb_trig_env.sv
dv/unit/trig/tb_trig.sv
