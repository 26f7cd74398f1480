# =============================================================================
# guard_window_reach.sby : cover task guard_window_reach
# =============================================================================
# The guard_window harness reaches a window end after a restart, a restart
# after a crossing with GUARD_WINDOW 0, and a window cut short by a smaller
# GUARD_WINDOW
[options]
mode cover
depth 12

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS --top guard_window erc_pkg.sv erc_cg_reg.sv erc_guard_sum.sv erc_guard_flag.sv erc_guard_err.sv erc_guard.sv guard_window.sv
prep -top guard_window

[files]
../../rtl/erc_pkg.sv
../../rtl/erc_cg_reg.sv
../../rtl/erc_guard_sum.sv
../../rtl/erc_guard_flag.sv
../../rtl/erc_guard_err.sv
../../rtl/erc_guard.sv
guard_window.sv
