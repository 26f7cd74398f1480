# =============================================================================
# dcol_bus_stream.sby : proof task dcol_bus_stream
# =============================================================================
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -G STREAM=1 --top dcol_bus erc_pkg.sv erc_core_bus.sv dcol_bus.sv
prep -top dcol_bus

[files]
../../rtl/erc_pkg.sv
../../rtl/erc_core_bus.sv
dcol_bus.sv
