# =============================================================================
# rst_stretch.sby : proof task rst_stretch
# =============================================================================
[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS --top rst_stretch erc_rst_stretch.sv rst_stretch.sv
prep -top rst_stretch

[files]
../../rtl/erc_rst_stretch.sv
rst_stretch.sv
