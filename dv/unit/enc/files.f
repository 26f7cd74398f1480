// =============================================================================
// files.f : source list of the enc unit test
// =============================================================================
rtl/erc_pkg.sv
rtl/erc_enc_pkg.sv
rtl/erc_evb_skid.sv
rtl/erc_enc_pack.sv
rtl/erc_enc.sv
dv/unit/enc/tb_enc.sv
