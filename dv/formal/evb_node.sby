# =============================================================================
# evb_node.sby : proof task evb_node
# =============================================================================
# erc_merge_node: keys never reordered, entries never lost or duplicated
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top evb_node_fv erc_pkg.sv erc_evb_pkg.sv erc_evb_skid.sv erc_merge_node.sv evb_node_fv.sv
prep -top evb_node_fv

[files]
../../rtl/erc_pkg.sv
../../rtl/erc_evb_pkg.sv
../../rtl/erc_evb_skid.sv
../../rtl/erc_merge_node.sv
evb_node_fv.sv
