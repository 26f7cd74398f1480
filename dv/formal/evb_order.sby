# =============================================================================
# evb_order.sby : proof task evb_order
# =============================================================================
# erc_evb, two columns: events leave once each in queue order, W frames and markers each
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top evb_order_fv erc_pkg.sv erc_evb_pkg.sv erc_evb_skid.sv erc_merge_node.sv erc_evb_tree.sv erc_evb.sv evb_order_fv.sv
prep -top evb_order_fv

[files]
../../rtl/erc_pkg.sv
../../rtl/erc_evb_pkg.sv
../../rtl/erc_evb_skid.sv
../../rtl/erc_merge_node.sv
../../rtl/erc_evb_tree.sv
../../rtl/erc_evb.sv
evb_order_fv.sv
