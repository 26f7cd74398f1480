# =============================================================================
# trig_dec.sby : proof task trig_dec
# =============================================================================
[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS --top trig_dec -G TAG_BITS=2 erc_pkg.sv erc_trig_dec.sv trig_dec.sv
prep -top trig_dec

[files]
../../rtl/erc_pkg.sv
../../rtl/erc_trig_dec.sv
trig_dec.sv
