// =============================================================================
// stream_slice.vlt : Verilator configuration of the STREAM slice
// =============================================================================
`verilator_config

hier_block -module "erc_core"
