# =============================================================================
# dcol_eoc.sby : proof task dcol_eoc
# =============================================================================
[options]
mode bmc
depth 28

[engines]
smtbmc boolector

[script]
read_slang -DFORMAL --top dcol_eoc erc_pkg.sv erc_ram_1r1w.sv erc_eoc_buf.sv erc_eoc_trig.sv dcol_eoc.sv
prep -top dcol_eoc

[files]
../../rtl/erc_pkg.sv
../../rtl/erc_ram_1r1w.sv
../../rtl/erc_eoc_buf.sv
../../rtl/erc_eoc_trig.sv
dcol_eoc.sv
