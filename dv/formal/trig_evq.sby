# =============================================================================
# trig_evq.sby : proof task trig_evq
# =============================================================================
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS --top trig_evq erc_pkg.sv erc_ram_1r1w.sv erc_trig_evq.sv trig_evq.sv
prep -top trig_evq

[files]
../../rtl/erc_pkg.sv
../../rtl/erc_ram_1r1w.sv
../../rtl/erc_trig_evq.sv
trig_evq.sv
