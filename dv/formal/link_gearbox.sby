# =============================================================================
# link_gearbox.sby : proof task link_gearbox
# =============================================================================
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS --top link_gearbox erc_pkg.sv erc_link_pack.sv erc_link_lane.sv erc_link.sv link_gearbox.sv
prep -top link_gearbox

[files]
../../rtl/erc_pkg.sv
../../rtl/erc_link_pack.sv
../../rtl/erc_link_lane.sv
../../rtl/erc_link.sv
link_gearbox.sv
