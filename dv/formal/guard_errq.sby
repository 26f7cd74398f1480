# =============================================================================
# guard_errq.sby : proof task guard_errq
# =============================================================================
[options]
mode prove
depth 16

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS --top guard_errq erc_pkg.sv erc_guard_err.sv guard_errq.sv
prep -top guard_errq

[files]
../../rtl/erc_pkg.sv
../../rtl/erc_guard_err.sv
guard_errq.sv
